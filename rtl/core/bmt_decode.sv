// Bundle decode

module bmt_decode
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  bundle_t id_bundle,
  output id_dec_t dec_issue_id
);

  logic [SYL_W-1:0] syl0;
  logic [SYL_W-1:0] syl1;
  logic [SYL_W-1:0] syl2;
  // The low bits of a slot-3 command go to the unit from the syllable register in ID
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SYL_W-1:0] syl3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0]       op0;
  logic [5:0]       op1;
  logic [5:0]       op2;
  logic [5:0]       op3;
  logic             size_ok2;
  logic [5:0]       fn2;
  alu_fn_e          imm_fn0;
  logic [XLEN-1:0]  imm0;

  assign syl0 = id_bundle.syl0;
  assign syl1 = id_bundle.syl1;
  assign syl2 = id_bundle.syl2;
  assign syl3 = id_bundle.syl3;
  assign op0 = syl0[31:26];
  assign op1 = syl1[31:26];
  assign op2 = syl2[31:26];
  assign op3 = syl3[31:26];
  assign fn2 = syl2[5:0];
  assign size_ok2 = syl2[7:6] != 2'd3;

  // Map the immediate forms of slot 0 onto the ALU
  always_comb begin
    imm0 = {{16{syl0[15]}}, syl0[15:0]};
    case (op0)
      OP0_ANDI: imm_fn0 = ALU_AND;
      OP0_ORI:  imm_fn0 = ALU_OR;
      OP0_XORI: imm_fn0 = ALU_XOR;
      OP0_SLLI: imm_fn0 = ALU_SLL;
      OP0_SRLI: imm_fn0 = ALU_SRL;
      OP0_SRAI: imm_fn0 = ALU_SRA;
      OP0_SLTI: imm_fn0 = ALU_SLT;
      OP0_SLTIU: imm_fn0 = ALU_SLTU;
      default: imm_fn0 = ALU_ADD;
    endcase
    if (op0 inside {OP0_ANDI, OP0_ORI, OP0_XORI}) begin
      imm0 = {16'd0, syl0[15:0]};
    end else if (op0 inside {OP0_SLLI, OP0_SRLI, OP0_SRAI}) begin
      imm0 = {27'd0, syl0[4:0]};
    end
  end

  always_comb begin
    dec_issue_id = '0;

    // Fixed register fields
    dec_issue_id.srd_idx[SRD_S0_A] = syl0[20:16];
    dec_issue_id.srd_idx[SRD_S0_B] = syl0[15:11];
    dec_issue_id.srd_idx[SRD_S1_BASE] = syl1[20:16];
    dec_issue_id.srd_idx[SRD_S1_DATA] = syl1[25:21];
    dec_issue_id.srd_idx[SRD_S2] = syl2[20:16];
    dec_issue_id.srd_idx[SRD_S3_A] = syl3[20:16];
    dec_issue_id.srd_idx[SRD_S3_B] = syl3[15:11];
    dec_issue_id.srd_idx[SRD_S3_C] = syl3[10:6];
    dec_issue_id.srd_bypass = '1;
    dec_issue_id.swr_idx[SWR_S0] = syl0[25:21];
    dec_issue_id.swr_idx[SWR_S1] = syl1[25:21];
    dec_issue_id.swr_idx[SWR_S2] = syl2[25:21];
    dec_issue_id.swr_idx[SWR_S3] = syl3[25:21];
    dec_issue_id.swr_idx[SWR_S3_HI] = syl3[25:21] + 5'd1;
    dec_issue_id.vwr_idx[0] = syl1[25:21];
    dec_issue_id.vwr_idx[1] = syl2[25:21];
    dec_issue_id.vwr_idx[2] = syl3[25:21];
    dec_issue_id.mwr_idx = syl2[23:21];
    dec_issue_id.vrd_idx[0] = syl1[25:21];
    dec_issue_id.vrd_idx[1] = syl1[15:11];
    dec_issue_id.vrd_idx[2] = syl2[20:16];
    dec_issue_id.vrd_idx[3] = syl2[15:11];
    dec_issue_id.vrd_idx[4] = syl3[25:21];
    dec_issue_id.vrd_idx[5] = syl3[20:16];
    dec_issue_id.s0_hint = syl0[15];
    dec_issue_id.s0_loopi_count = syl0[25:12];
    dec_issue_id.s0_cond = op0[2:0];
    dec_issue_id.s0_fn = ALU_OR;
    dec_issue_id.s0_res = RES_NONE;
    dec_issue_id.s3_ctx = syl3[5:4];

    // Slot 0
    case (op0)
      OP0_NOP: begin
      end
      OP0_ALU: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.illegal[0] = syl0[3:0] > ALU_MAXU;
        dec_issue_id.s0_fn = alu_fn_e'(syl0[3:0]);
        dec_issue_id.s0_res = RES_ALU;
        dec_issue_id.srd_used[SRD_S0_A] = 1'b1;
        dec_issue_id.srd_used[SRD_S0_B] = 1'b1;
        dec_issue_id.swr_used[SWR_S0] = 1'b1;
      end
      OP0_ADDI, OP0_ANDI, OP0_ORI, OP0_XORI, OP0_SLLI, OP0_SRLI, OP0_SRAI, OP0_SLTI, OP0_SLTIU: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_fn = imm_fn0;
        dec_issue_id.s0_res = RES_ALU;
        dec_issue_id.s0_use_imm = 1'b1;
        dec_issue_id.s0_imm = imm0;
        dec_issue_id.srd_used[SRD_S0_A] = 1'b1;
        dec_issue_id.swr_used[SWR_S0] = 1'b1;
      end
      OP0_LUI: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_res = RES_ALU;
        dec_issue_id.s0_use_imm = 1'b1;
        dec_issue_id.s0_zero_a = 1'b1;
        dec_issue_id.s0_imm = {syl0[15:0], 16'd0};
        dec_issue_id.swr_used[SWR_S0] = 1'b1;
      end
      OP0_BEQ, OP0_BNE, OP0_BLT, OP0_BGE, OP0_BLTU, OP0_BGEU: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_BCOND;
        dec_issue_id.srd_idx[SRD_S0_B] = syl0[25:21];
        dec_issue_id.srd_used[SRD_S0_A] = 1'b1;
        dec_issue_id.srd_used[SRD_S0_B] = 1'b1;
        dec_issue_id.srd_bypass[SRD_S0_A] = 1'b0;
        dec_issue_id.srd_bypass[SRD_S0_B] = 1'b0;
      end
      OP0_BANY, OP0_BALL: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_BMASK;
        dec_issue_id.mrd_used[MRD_S0] = 1'b1;
      end
      OP0_JMP: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_JUMP;
      end
      OP0_JAL: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_JUMP;
        dec_issue_id.s0_jal = 1'b1;
        dec_issue_id.s0_res = RES_ALU;
        dec_issue_id.s0_use_imm = 1'b1;
        dec_issue_id.swr_used[SWR_S0] = 1'b1;
      end
      OP0_JR: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_JR;
        dec_issue_id.srd_used[SRD_S0_A] = 1'b1;
        dec_issue_id.srd_bypass[SRD_S0_A] = 1'b0;
      end
      OP0_LOOP: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_LOOP;
        dec_issue_id.illegal[0] = syl0[PC_W-1:0] == '0;
        dec_issue_id.srd_used[SRD_S0_A] = 1'b1;
        dec_issue_id.srd_bypass[SRD_S0_A] = 1'b0;
      end
      OP0_LOOPI: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_LOOPI;
        dec_issue_id.illegal[0] = syl0[PC_W-1:0] == '0;
      end
      OP0_LBRK: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_LBRK;
      end
      OP0_HALT: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_HALT;
      end
      OP0_DBRD: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_res = RES_DBRD;
        dec_issue_id.swr_used[SWR_S0] = 1'b1;
      end
      OP0_DBCLR, OP0_DBSET, OP0_EXSETR: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_dbclr = op0 == OP0_DBCLR;
        dec_issue_id.s0_dbset = op0 == OP0_DBSET;
        dec_issue_id.s0_exsetr = op0 == OP0_EXSETR;
        dec_issue_id.srd_used[SRD_S0_A] = 1'b1;
      end
      OP0_EXSET: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_exset = 1'b1;
        dec_issue_id.mrd_used[MRD_S0] = 1'b1;
      end
      OP0_DBANY, OP0_DBALL: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_DIV;
        dec_issue_id.s0_hint = syl0[24];
        dec_issue_id.s0_div_all = op0 == OP0_DBALL;
        dec_issue_id.s0_div_t_is_f = syl0[10:0] == 11'd1;
        dec_issue_id.s0_div_f_is_j = syl0[20:11] == 10'd1;
        dec_issue_id.s0_div_t_is_j = {syl0[10], syl0[10:0]} == {{2{syl0[20]}}, syl0[20:11]};
        dec_issue_id.mrd_used[MRD_S0] = 1'b1;
      end
      OP0_DPOP: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_ctl = CTL_DPOP;
      end
      OP0_EXGET: begin
        dec_issue_id.active[0] = 1'b1;
        dec_issue_id.s0_exget = 1'b1;
        dec_issue_id.s0_res = RES_ALU;
        dec_issue_id.s0_use_imm = 1'b1;
        dec_issue_id.swr_used[SWR_S0] = 1'b1;
      end
      default: begin
        dec_issue_id.illegal[0] = 1'b1;
      end
    endcase

    // Slot 1
    dec_issue_id.mrd_idx[MRD_S0] = syl0[23:21];
    dec_issue_id.mrd_idx[MRD_S1] = syl1[15:13];
    dec_issue_id.s1_offset = {{16{syl1[15]}}, syl1[15:0]};
    dec_issue_id.srd_idx[SRD_S1_HIGH] = syl1[20:16] + 5'd1;
    dec_issue_id.srd_idx[SRD_S1_LEN] = syl1[10:6];
    dec_issue_id.s1_tag = syl1[2:0];
    case (op1)
      OP1_NOP: begin
      end
      OP1_LB, OP1_LBU, OP1_LH, OP1_LHU, OP1_LW: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.srd_used[SRD_S1_BASE] = 1'b1;
        dec_issue_id.swr_used[SWR_S1] = 1'b1;
      end
      OP1_SB, OP1_SH, OP1_SW: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.s1_store = 1'b1;
        dec_issue_id.srd_used[SRD_S1_BASE] = 1'b1;
        dec_issue_id.srd_used[SRD_S1_DATA] = 1'b1;
      end
      OP1_VLD, OP1_VST: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.s1_store = op1 == OP1_VST;
        dec_issue_id.s1_offset = {{19{syl1[12]}}, syl1[12:0]};
        dec_issue_id.srd_used[SRD_S1_BASE] = 1'b1;
        dec_issue_id.mrd_used[MRD_S1] = 1'b1;
        dec_issue_id.vrd_used[0] = op1 == OP1_VST;
        dec_issue_id.vwr_used[0] = op1 == OP1_VLD;
      end
      OP1_VLDG, OP1_VSTS: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.s1_store = op1 == OP1_VSTS;
        dec_issue_id.s1_offset = '0;
        dec_issue_id.s1_lanes = 1'b1;
        dec_issue_id.mrd_idx[MRD_S1] = syl1[10:8];
        dec_issue_id.srd_used[SRD_S1_BASE] = 1'b1;
        dec_issue_id.mrd_used[MRD_S1] = 1'b1;
        dec_issue_id.vrd_used[0] = op1 == OP1_VSTS;
        dec_issue_id.vrd_used[1] = 1'b1;
        dec_issue_id.vwr_used[0] = op1 == OP1_VLDG;
      end
      OP1_VXTR, OP1_VINS: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.illegal[1] = (syl1[12:7] == 6'd0) || (syl1[12:7] > 6'd32);
        dec_issue_id.s1_store = op1 == OP1_VINS;
        dec_issue_id.s1_offset = {19'd0, syl1[12:0]};
        dec_issue_id.s1_lanes = 1'b1;
        dec_issue_id.vrd_idx[1] = syl1[20:16];
        dec_issue_id.mrd_used[MRD_S1] = 1'b1;
        dec_issue_id.vrd_used[0] = op1 == OP1_VINS;
        dec_issue_id.vrd_used[1] = 1'b1;
        dec_issue_id.vwr_used[0] = op1 == OP1_VXTR;
      end
      OP1_DMRD, OP1_DMWR: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.s1_dma = 1'b1;
        dec_issue_id.srd_idx[SRD_S1_DATA] = syl1[15:11];
        dec_issue_id.srd_used[SRD_S1_BASE] = 1'b1;
        dec_issue_id.srd_used[SRD_S1_HIGH] = 1'b1;
        dec_issue_id.srd_used[SRD_S1_DATA] = 1'b1;
        dec_issue_id.srd_used[SRD_S1_LEN] = 1'b1;
      end
      OP1_DMTRD, OP1_DMTWR: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.s1_dma = 1'b1;
        dec_issue_id.vrd_idx[0] = syl1[15:11];
        dec_issue_id.vrd_idx[1] = syl1[10:6];
        dec_issue_id.mrd_idx[MRD_S1] = syl1[5:3];
        dec_issue_id.srd_used[SRD_S1_BASE] = 1'b1;
        dec_issue_id.srd_used[SRD_S1_HIGH] = 1'b1;
        dec_issue_id.vrd_used[1:0] = 2'b11;
        dec_issue_id.mrd_used[MRD_S1] = 1'b1;
      end
      OP1_DMWAIT: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.s1_dmwait = 1'b1;
        dec_issue_id.swr_used[SWR_S1] = 1'b1;
      end
      OP1_RXPOP: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.mrd_idx[MRD_S1] = syl1[10:8];
        dec_issue_id.mrd_used[MRD_S1] = 1'b1;
        dec_issue_id.vwr_used[0] = 1'b1;
      end
      OP1_RXSTAT, OP1_RXMETA: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.s1_offset = {31'd0, syl1[0]};
        dec_issue_id.mrd_idx[MRD_S1] = syl1[10:8];
        dec_issue_id.vrd_idx[0] = syl1[20:16];
        dec_issue_id.mrd_used[MRD_S1] = 1'b1;
        dec_issue_id.vrd_used[0] = 1'b1;
        dec_issue_id.vwr_used[0] = 1'b1;
      end
      OP1_TXSEG, OP1_TXMETA, OP1_TXPUSH: begin
        dec_issue_id.active[1] = 1'b1;
        dec_issue_id.mrd_idx[MRD_S1] = syl1[10:8];
        dec_issue_id.vrd_idx[0] = syl1[20:16];
        dec_issue_id.mrd_used[MRD_S1] = 1'b1;
        dec_issue_id.vrd_used[0] = 1'b1;
        dec_issue_id.vrd_used[1] = op1 != OP1_TXSEG;
      end
      default: begin
        dec_issue_id.illegal[1] = 1'b1;
      end
    endcase

    // Slot 2
    dec_issue_id.mrd_idx[MRD_S2_K] = syl2[10:8];
    dec_issue_id.mrd_idx[MRD_S2_A] = syl2[18:16];
    dec_issue_id.mrd_idx[MRD_S2_B] = syl2[13:11];
    case (op2)
      OP2_NOP: begin
      end
      OP2_VOP, OP2_VOPI: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.illegal[2] = !size_ok2 || fn2 > VFN_MAXU;
        dec_issue_id.vrd_used[2] = 1'b1;
        dec_issue_id.vrd_used[3] = op2 == OP2_VOP;
        dec_issue_id.vwr_used[1] = 1'b1;
        dec_issue_id.mrd_used[MRD_S2_K] = 1'b1;
      end
      OP2_VCMP: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.illegal[2] = !size_ok2 || fn2 > VCMP_LEU;
        dec_issue_id.vrd_used[2] = 1'b1;
        dec_issue_id.vrd_used[3] = 1'b1;
        dec_issue_id.mwr_used = 1'b1;
        dec_issue_id.mrd_used[MRD_S2_K] = 1'b1;
      end
      OP2_VSEL, OP2_VFSH, OP2_VFSHI: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.vrd_used[2] = 1'b1;
        dec_issue_id.vrd_used[3] = 1'b1;
        dec_issue_id.vwr_used[1] = 1'b1;
        dec_issue_id.mrd_used[MRD_S2_K] = 1'b1;
        if (op2 == OP2_VFSH) begin
          dec_issue_id.srd_idx[SRD_S2] = syl2[4:0];
          dec_issue_id.srd_used[SRD_S2] = 1'b1;
        end
      end
      OP2_VBCST, OP2_VIOTA: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.illegal[2] = !size_ok2;
        dec_issue_id.srd_used[SRD_S2] = op2 == OP2_VBCST;
        dec_issue_id.vwr_used[1] = 1'b1;
        dec_issue_id.mrd_used[MRD_S2_K] = 1'b1;
      end
      OP2_VSHUF, OP2_VCOMP: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.illegal[2] = !size_ok2;
        dec_issue_id.vrd_used[2] = 1'b1;
        dec_issue_id.vrd_used[3] = op2 == OP2_VSHUF;
        dec_issue_id.vwr_used[1] = 1'b1;
        dec_issue_id.mrd_used[MRD_S2_K] = 1'b1;
      end
      OP2_VEXT: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.vrd_used[2] = 1'b1;
        dec_issue_id.swr_used[SWR_S2] = 1'b1;
      end
      OP2_MLOG: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.illegal[2] = fn2 > MFN_NOT;
        dec_issue_id.mrd_used[MRD_S2_A] = 1'b1;
        dec_issue_id.mrd_used[MRD_S2_B] = fn2 != MFN_NOT;
        dec_issue_id.mwr_used = 1'b1;
      end
      OP2_MSETL: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.srd_used[SRD_S2] = 1'b1;
        dec_issue_id.mwr_used = 1'b1;
      end
      OP2_MGETL: begin
        dec_issue_id.active[2] = 1'b1;
        dec_issue_id.mrd_used[MRD_S2_A] = 1'b1;
        dec_issue_id.swr_used[SWR_S2] = 1'b1;
      end
      default: begin
        dec_issue_id.illegal[2] = 1'b1;
      end
    endcase

    // Slot 3
    dec_issue_id.mrd_idx[MRD_S3] = syl3[10:8];
    case (op3)
      OP3_NOP: begin
      end
      OP3_CCMD: begin
        dec_issue_id.active[3] = 1'b1;
        dec_issue_id.illegal[3] = syl3[3:2] == CMODE_NONE;
        dec_issue_id.s3_ccmd = 1'b1;
        dec_issue_id.s3_crc = syl3[3:2] == CMODE_CRC;
        dec_issue_id.s3_both = syl3[3:2] == CMODE_BOTH;
        dec_issue_id.srd_used[SRD_S3_A] = 1'b1;
        dec_issue_id.srd_used[SRD_S3_B] = 1'b1;
        dec_issue_id.srd_used[SRD_S3_C] = 1'b1;
        dec_issue_id.swr_used[SWR_S3] = 1'b1;
      end
      OP3_CCTX: begin
        dec_issue_id.active[3] = 1'b1;
        dec_issue_id.s3_cctx = 1'b1;
        dec_issue_id.srd_used[SRD_S3_A] = 1'b1;
        dec_issue_id.srd_used[SRD_S3_B] = 1'b1;
      end
      OP3_VCUPD: begin
        dec_issue_id.active[3] = 1'b1;
        dec_issue_id.s3_vcupd = 1'b1;
        dec_issue_id.vrd_used[4] = 1'b1;
        dec_issue_id.vrd_used[5] = 1'b1;
        dec_issue_id.vwr_used[2] = 1'b1;
        dec_issue_id.mrd_used[MRD_S3] = 1'b1;
      end
      OP3_VGUARD: begin
        dec_issue_id.active[3] = 1'b1;
        dec_issue_id.s3_vguard = 1'b1;
        dec_issue_id.srd_used[SRD_S3_A] = 1'b1;
        dec_issue_id.srd_used[SRD_S3_B] = 1'b1;
        dec_issue_id.srd_used[SRD_S3_C] = 1'b1;
        dec_issue_id.vwr_used[2] = 1'b1;
      end
      default: begin
        dec_issue_id.illegal[3] = 1'b1;
      end
    endcase

    // Drop what an illegal syllable would read or write
    if (dec_issue_id.illegal[0]) begin
      dec_issue_id.active[0] = 1'b0;
      dec_issue_id.s0_ctl = CTL_NONE;
      dec_issue_id.srd_used[SRD_S0_B:SRD_S0_A] = '0;
      dec_issue_id.swr_used[SWR_S0] = 1'b0;
      dec_issue_id.mrd_used[MRD_S0] = 1'b0;
    end
    if (dec_issue_id.illegal[1]) begin
      dec_issue_id.active[1] = 1'b0;
      dec_issue_id.s1_store = 1'b0;
      dec_issue_id.srd_used[SRD_S1_DATA:SRD_S1_BASE] = '0;
      dec_issue_id.srd_used[SRD_S1_LEN:SRD_S1_HIGH] = '0;
      dec_issue_id.s1_dma = 1'b0;
      dec_issue_id.s1_dmwait = 1'b0;
      dec_issue_id.swr_used[SWR_S1] = 1'b0;
      dec_issue_id.vrd_used[1:0] = '0;
      dec_issue_id.vwr_used[0] = 1'b0;
      dec_issue_id.mrd_used[MRD_S1] = 1'b0;
    end
    if (dec_issue_id.illegal[2]) begin
      dec_issue_id.active[2] = 1'b0;
      dec_issue_id.srd_used[SRD_S2] = 1'b0;
      dec_issue_id.vrd_used[3:2] = '0;
      dec_issue_id.vwr_used[1] = 1'b0;
      dec_issue_id.mwr_used = 1'b0;
      dec_issue_id.mrd_used[MRD_S2_B:MRD_S2_K] = '0;
    end
    if (dec_issue_id.illegal[3]) begin
      dec_issue_id.active[3] = 1'b0;
      dec_issue_id.s3_ccmd = 1'b0;
      dec_issue_id.srd_used[SRD_S3_C:SRD_S3_A] = '0;
      dec_issue_id.swr_used[SWR_S3] = 1'b0;
    end
  end

endmodule

// Masked-lane write checker

// Checkers look at whole structs and use only some fields, and their reset disables properties
// that the design resets asynchronously
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET

module bmt_lane_write_chk
  import bmt_pkg::*;
#(
  // Cycles from the issue edge to the vector ALU write
  parameter int unsigned VALU_WRITE_STAGE = 2
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // Vector ALU, from issue to write
  input  valu_uop_t             pipe_valu_uop,
  input  vreg_wr_t              valu_vrf_wr,
  input  mreg_wr_t              valu_vrf_mwr,

  // Load-store entry built in EX1
  input  lsu_uop_t              lsu_uop_ex1,
  input  logic                  lsu_enqueue_ex1,
  input  logic [VBYTES-1:0]     lsu_strb_ex1,
  input  logic [NUM_LANES-1:0]  lsu_lane_en_ex1,

  // Incremental checksum update in EX1
  input  ccu_uop_t              ccu_uop_ex1,
  input  logic [VBYTES-1:0]     ccu_incr_byte_en_ex1
);

  logic [VALU_WRITE_STAGE:1][VBYTES-1:0] valu_allowed_q;
  logic [VBYTES-1:0]                     valu_allowed;
  logic [VBYTES-1:0]                     exec_bytes;
  logic [VBYTES-1:0]                     elem_bytes;
  logic [VBYTES-1:0]                     lsu_allowed;
  logic [VBYTES-1:0]                     ccu_allowed;
  logic [NUM_LANES-1:0]                  lsu_lane_allowed;
  logic                                  lsu_vector;
  logic                                  lsu_lanes;

  // Bytes a vector ALU micro-op may write, from the EXEC and mask it issued with
  always_comb begin
    for (int j = 0; j < VBYTES; j++) begin
      exec_bytes[j] = pipe_valu_uop.exec[j/4];
      case (pipe_valu_uop.size)
        ESZ_8: elem_bytes[j] = pipe_valu_uop.mask[j];
        ESZ_16: elem_bytes[j] = pipe_valu_uop.mask[j&~1];
        default: elem_bytes[j] = pipe_valu_uop.mask[j&~3];
      endcase
    end
    case (pipe_valu_uop.op)
      OP2_VSEL, OP2_VCOMP, OP2_MLOG, OP2_MSETL: valu_allowed = exec_bytes;
      OP2_VFSH, OP2_VFSHI: valu_allowed = exec_bytes & pipe_valu_uop.mask;
      default: valu_allowed = exec_bytes & elem_bytes;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valu_allowed_q <= '0;
    end else begin
      valu_allowed_q[1] <= valu_allowed;
      for (int stage = 2; stage <= VALU_WRITE_STAGE; stage++) begin
        valu_allowed_q[stage] <= valu_allowed_q[stage-1];
      end
    end
  end

  a_valu_vector_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      valu_vrf_wr.valid |-> (valu_vrf_wr.byte_en & ~valu_allowed_q[VALU_WRITE_STAGE]) == '0);

  a_valu_mask_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      valu_vrf_mwr.valid |-> (valu_vrf_mwr.bit_en & ~valu_allowed_q[VALU_WRITE_STAGE]) == '0);

  // Bytes and lanes a load-store micro-op may touch
  assign lsu_vector = lsu_uop_ex1.op inside {OP1_VLD, OP1_VST};
  assign lsu_lanes = lsu_uop_ex1.op inside {OP1_VLDG, OP1_VSTS};

  always_comb begin
    for (int j = 0; j < VBYTES; j++) begin
      lsu_allowed[j] = lsu_uop_ex1.mask[j] && lsu_uop_ex1.exec[j/4];
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lsu_lane_allowed[lane] = lsu_uop_ex1.mask[4*lane] && lsu_uop_ex1.exec[lane];
    end
  end

  a_lsu_vector_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_enqueue_ex1 && lsu_vector |-> (lsu_strb_ex1 & ~lsu_allowed) == '0);

  a_lsu_lane_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_enqueue_ex1 && lsu_lanes |-> (lsu_lane_en_ex1 & ~lsu_lane_allowed) == '0);

  // Lanes of the incremental checksum update
  always_comb begin
    for (int j = 0; j < VBYTES; j++) begin
      ccu_allowed[j] = ccu_uop_ex1.exec[j/4] && ccu_uop_ex1.mask[4*(j/4)];
    end
  end

  a_ccu_update_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ccu_uop_ex1.valid && (ccu_uop_ex1.op == OP3_VCUPD) |-> (ccu_incr_byte_en_ex1 & ~ccu_allowed) == '0);

endmodule

bind bmt_core bmt_lane_write_chk u_lane_write_chk (
  .clk                  (clk),
  .rst_n                (core_rst_n),
  .pipe_valu_uop        (pipe_valu_uop),
  .valu_vrf_wr          (valu_vrf_wr),
  .valu_vrf_mwr         (valu_vrf_mwr),
  .lsu_uop_ex1          (u_lsu.uop_ex1),
  .lsu_enqueue_ex1      (u_lsu.enqueue_ex1),
  .lsu_strb_ex1         (u_lsu.entry_ex1.strb),
  .lsu_lane_en_ex1      (u_lsu.entry_ex1.lane_en),
  .ccu_uop_ex1          (u_ccu.uop_ex1),
  .ccu_incr_byte_en_ex1 (u_ccu.incr_byte_en_ex1)
);

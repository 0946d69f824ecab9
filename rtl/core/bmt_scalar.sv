// Scalar registers and slot-0 ALU

module bmt_scalar
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Reads in ID
  input  logic [NUM_SRD-1:0][SREG_IDX_W-1:0]   issue_scalar_rd_idx_id,
  output logic [NUM_SRD-1:0][XLEN-1:0]         scalar_issue_rd_data_id,

  // Branch operands through one-hot selects decoded in IF
  input  logic [NUM_SREGS-1:0]                 issue_scalar_rs_sel_id,
  input  logic [NUM_SREGS-1:0]                 issue_scalar_rt_sel_id,
  output logic [XLEN-1:0]                      scalar_issue_rs_id,
  output logic [XLEN-1:0]                      scalar_issue_rt_id,

  // Slot-0 operation in EX1
  input  logic                                 issue_scalar_wr_ex1,
  input  logic                                 issue_scalar_commit_ex1,
  input  logic [SREG_IDX_W-1:0]                issue_scalar_rd_ex1,
  input  res_e                                 issue_scalar_res_ex1,
  input  alu_fn_e                              issue_scalar_fn_ex1,
  input  logic [XLEN-1:0]                      issue_scalar_opa_ex1,
  input  logic [XLEN-1:0]                      issue_scalar_opb_ex1,
  input  logic [XLEN-1:0]                      host_pipe_db_h2c,
  output sreg_wr_t                             scalar_all_wr_ex1,

  // Unit writes
  input  sreg_wr_t                             lsu_pipe_sreg_wr,
  input  sreg_wr_t                             valu_pipe_sreg_wr,
  input  sreg_wr_t [1:0]                       ccu_pipe_sreg_wr,
  input  sreg_wr_t                             issue_all_dmwait_wr_ex1,

  // Debug access while halted
  input  logic [SREG_IDX_W-1:0]                debug_scalar_idx,
  output logic [XLEN-1:0]                      scalar_debug_rdata,
  input  sreg_wr_t                             debug_scalar_wr
);

  localparam int unsigned SHAMT_W = $clog2(XLEN);
  localparam int unsigned NUM_WR_PORTS = 7;

  logic [XLEN-1:0]                regs_q[NUM_SREGS];
  logic [XLEN-1:0]                alu_result_ex1;
  logic [XLEN-1:0]                result_ex1;
  logic [SHAMT_W-1:0]             shamt_ex1;
  logic                           lt_signed_ex1;
  logic                           lt_unsigned_ex1;
  logic                           bypass_valid_ex1;
  logic [NUM_SRD-1:0][XLEN-1:0]   read_id;
  sreg_wr_t [NUM_WR_PORTS-1:0]    wr_ports;

  // Slot-0 ALU
  assign shamt_ex1 = issue_scalar_opb_ex1[SHAMT_W-1:0];
  assign lt_signed_ex1 = $signed(issue_scalar_opa_ex1) < $signed(issue_scalar_opb_ex1);
  assign lt_unsigned_ex1 = issue_scalar_opa_ex1 < issue_scalar_opb_ex1;

  always_comb begin
    case (issue_scalar_fn_ex1)
      ALU_ADD:  alu_result_ex1 = issue_scalar_opa_ex1 + issue_scalar_opb_ex1;
      ALU_SUB:  alu_result_ex1 = issue_scalar_opa_ex1 - issue_scalar_opb_ex1;
      ALU_AND:  alu_result_ex1 = issue_scalar_opa_ex1 & issue_scalar_opb_ex1;
      ALU_OR:   alu_result_ex1 = issue_scalar_opa_ex1 | issue_scalar_opb_ex1;
      ALU_XOR:  alu_result_ex1 = issue_scalar_opa_ex1 ^ issue_scalar_opb_ex1;
      ALU_SLL:  alu_result_ex1 = issue_scalar_opa_ex1 << shamt_ex1;
      ALU_SRL:  alu_result_ex1 = issue_scalar_opa_ex1 >> shamt_ex1;
      ALU_SRA:  alu_result_ex1 = $unsigned($signed(issue_scalar_opa_ex1) >>> shamt_ex1);
      ALU_SLT:  alu_result_ex1 = {{(XLEN - 1) {1'b0}}, lt_signed_ex1};
      ALU_SLTU: alu_result_ex1 = {{(XLEN - 1) {1'b0}}, lt_unsigned_ex1};
      ALU_MIN:  alu_result_ex1 = lt_signed_ex1 ? issue_scalar_opa_ex1 : issue_scalar_opb_ex1;
      ALU_MAX:  alu_result_ex1 = lt_signed_ex1 ? issue_scalar_opb_ex1 : issue_scalar_opa_ex1;
      ALU_MINU: alu_result_ex1 = lt_unsigned_ex1 ? issue_scalar_opa_ex1 : issue_scalar_opb_ex1;
      ALU_MAXU: alu_result_ex1 = lt_unsigned_ex1 ? issue_scalar_opb_ex1 : issue_scalar_opa_ex1;
      default:  alu_result_ex1 = '0;
    endcase
  end

  // Read the doorbell at commit so that an older dbclr is seen
  assign result_ex1 = (issue_scalar_res_ex1 == RES_DBRD) ? host_pipe_db_h2c : alu_result_ex1;

  assign scalar_all_wr_ex1.valid = issue_scalar_wr_ex1 && issue_scalar_commit_ex1;
  assign scalar_all_wr_ex1.idx = issue_scalar_rd_ex1;
  assign scalar_all_wr_ex1.data = result_ex1;

  // Read ports, with the EX1 result forwarded to non-branch operands
  assign bypass_valid_ex1 = issue_scalar_wr_ex1 && (issue_scalar_rd_ex1 != '0);

  always_comb begin
    for (int port = 0; port < NUM_SRD; port++) begin
      read_id[port] = regs_q[issue_scalar_rd_idx_id[port]];
      if (bypass_valid_ex1 && (issue_scalar_rd_idx_id[port] == issue_scalar_rd_ex1)) begin
        scalar_issue_rd_data_id[port] = result_ex1;
      end else begin
        scalar_issue_rd_data_id[port] = read_id[port];
      end
    end
  end

  // Read branch operands as an AND-OR over the registers
  always_comb begin
    scalar_issue_rs_id = '0;
    scalar_issue_rt_id = '0;
    for (int index = 1; index < NUM_SREGS; index++) begin
      scalar_issue_rs_id = scalar_issue_rs_id | ({XLEN{issue_scalar_rs_sel_id[index]}} & regs_q[index]);
      scalar_issue_rt_id = scalar_issue_rt_id | ({XLEN{issue_scalar_rt_sel_id[index]}} & regs_q[index]);
    end
  end

  assign scalar_debug_rdata = regs_q[debug_scalar_idx];

  // Write ports never meet on one register, the scoreboard keeps one writer
  assign wr_ports = {
    issue_all_dmwait_wr_ex1,
    debug_scalar_wr,
    ccu_pipe_sreg_wr[1],
    ccu_pipe_sreg_wr[0],
    valu_pipe_sreg_wr,
    lsu_pipe_sreg_wr,
    scalar_all_wr_ex1
  };

  // Hold r0 at zero
  assign regs_q[0] = '0;

  for (genvar index = 1; index < NUM_SREGS; index++) begin : g_reg
    logic            wr_en;
    logic [XLEN-1:0] wr_data;

    always_comb begin
      wr_en = 1'b0;
      wr_data = '0;
      for (int port = 0; port < NUM_WR_PORTS; port++) begin
        if (wr_ports[port].valid && (wr_ports[port].idx == SREG_IDX_W'(index))) begin
          wr_en = 1'b1;
          wr_data = wr_ports[port].data;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_q[index] <= '0;
      end else if (wr_en) begin
        regs_q[index] <= wr_data;
      end
    end
  end

endmodule

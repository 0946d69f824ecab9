// A vector ALU write never enables a byte of a lane that is off

module bmt_lane_valu_prop
  import bmt_pkg::*;
#(
  // Cycles from the issue edge to the write, EX2 in this design
  parameter int unsigned WRITE_STAGE = 2
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  valu_uop_t            pipe_valu_uop,
  input  logic [VLEN-1:0]      va,
  input  logic [VLEN-1:0]      vb,
  input  logic                 commit
);

  vreg_wr_t                         vrf_wr;
  mreg_wr_t                         mask_wr;
  sreg_wr_t                         sreg_wr;
  logic                             busy;
  logic [VBYTES-1:0]                exec_bytes;
  logic [VBYTES-1:0]                elem_bytes;
  logic [VBYTES-1:0]                allowed;
  logic [WRITE_STAGE:1][VBYTES-1:0] allowed_q;
  logic                             initialized_q;

  // The proof starts from reset
  initial initialized_q = 1'b0;

  bmt_valu u_valu (
    .clk               (clk),
    .rst_n             (rst_n),
    .pipe_valu_uop     (pipe_valu_uop),
    .vrf_valu_va       (va),
    .vrf_valu_vb       (vb),
    .pipe_all_commit   (commit),
    .valu_vrf_wr       (vrf_wr),
    .valu_vrf_mwr      (mask_wr),
    .valu_pipe_sreg_wr (sreg_wr),
    .valu_busy         (busy)
  );

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == initialized_q);
  end

  // Bytes the issued micro-op may write, by its EXEC and mask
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
      OP2_VSEL, OP2_VCOMP, OP2_MLOG, OP2_MSETL: allowed = exec_bytes;
      OP2_VFSH, OP2_VFSHI: allowed = exec_bytes & pipe_valu_uop.mask;
      default: allowed = exec_bytes & elem_bytes;
    endcase
  end

  always_ff @(posedge clk) begin
    allowed_q[1] <= allowed;
    for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
      allowed_q[stage] <= allowed_q[stage-1];
    end
  end

  // Check the vector and mask register write enables
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      if (vrf_wr.valid) begin
        assert ((vrf_wr.byte_en & ~allowed_q[WRITE_STAGE]) == '0);
      end
      if (mask_wr.valid) begin
        assert ((mask_wr.bit_en & ~allowed_q[WRITE_STAGE]) == '0);
      end
    end
  end

endmodule

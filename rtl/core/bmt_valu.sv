// Vector ALU and permute, slot 2

module bmt_valu
  import bmt_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,

  input  valu_uop_t       pipe_valu_uop,
  input  logic [VLEN-1:0] vrf_valu_va,
  input  logic [VLEN-1:0] vrf_valu_vb,
  input  logic            pipe_all_commit,

  output vreg_wr_t        valu_vrf_wr,
  output mreg_wr_t        valu_vrf_mwr,
  output sreg_wr_t        valu_pipe_sreg_wr,
  output logic            valu_busy
);

endmodule

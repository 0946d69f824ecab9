// Vector and mask register files

module bmt_vrf
  import bmt_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,

  // Six vector reads: slot 1 (0, 1), slot 2 (2, 3), slot 3 (4, 5)
  input  logic [5:0][VREG_IDX_W-1:0] pipe_vrf_rd_idx,
  output logic [5:0][VLEN-1:0]       vrf_all_rd_data,

  // Six mask reads: slot 0, slot 1, slot 2 mk, ma, mb, slot 3
  input  logic [5:0][MREG_IDX_W-1:0] pipe_vrf_mrd_idx,
  output logic [5:0][VBYTES-1:0]     vrf_pipe_mrd_data,

  input  vreg_wr_t                   lsu_vrf_wr,
  input  vreg_wr_t                   valu_vrf_wr,
  input  vreg_wr_t                   ccu_vrf_wr,
  input  mreg_wr_t                   valu_vrf_mwr,

  input  dbg_req_t                   pipe_vrf_dbg,
  output logic [63:0]                vrf_pipe_dbg_rdata
);

endmodule

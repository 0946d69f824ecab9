// Load-store unit, slot 1

module bmt_lsu
  import bmt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input  logic                 clk,
  input  logic                 rst_n,

  input  lsu_uop_t             pipe_lsu_uop,
  input  logic [VLEN-1:0]      vrf_lsu_vs,
  input  logic [VLEN-1:0]      vrf_lsu_vb,
  input  logic                 pipe_all_commit,
  output logic                 lsu_pipe_ready,
  output fault_t               lsu_pipe_fault,
  output logic                 lsu_pipe_store_pending,

  output sreg_wr_t             lsu_pipe_sreg_wr,
  output vreg_wr_t             lsu_vrf_wr,

  output logic                 lsu_ldm_req_valid,
  input  logic                 ldm_lsu_req_ready,
  output ldm_req_t             lsu_ldm_req,
  input  ldm_rsp_t             ldm_lsu_rsp,

  // Ordering against the CRC reader
  output logic                 lsu_ccu_pending_valid,
  output logic [SEQ_W-1:0]     lsu_ccu_pending_seq,
  input  engine_range_t [3:0]  ccu_lsu_unread,
  input  ring_state_t          periph_lsu_ring,

  output logic                 lsu_busy
);

endmodule

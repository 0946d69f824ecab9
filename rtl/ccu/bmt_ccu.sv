// CRC and checksum unit, slot 3

module bmt_ccu
  import bmt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input  logic                   clk,
  input  logic                   rst_n,

  input  ccu_uop_t               pipe_ccu_uop,
  input  logic [VLEN-1:0]        vrf_ccu_vd,
  input  logic [VLEN-1:0]        vrf_ccu_va,
  input  logic                   pipe_all_commit,
  output logic                   ccu_pipe_ready,
  output logic [NUM_CRC_CTX-1:0] ccu_pipe_ctx_inuse,
  output logic [NUM_CRC_CTX-1:0] ccu_pipe_ctx_wide,
  output fault_t                 ccu_pipe_fault,

  output sreg_wr_t [1:0]         ccu_pipe_sreg_wr,
  output vreg_wr_t               ccu_vrf_wr,

  output logic                   ccu_ldm_req_valid,
  input  logic                   ldm_ccu_req_ready,
  output ldm_req_t               ccu_ldm_req,
  input  ldm_rsp_t               ldm_ccu_rsp,

  input  logic                   lsu_ccu_pending_valid,
  input  logic [SEQ_W-1:0]       lsu_ccu_pending_seq,
  output engine_range_t [3:0]    ccu_lsu_unread,
  input  ring_state_t            periph_ccu_ring,

  output logic                   ccu_busy
);

endmodule

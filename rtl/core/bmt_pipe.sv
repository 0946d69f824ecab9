// Core pipeline: fetch, issue, scalar slot and lane control

module bmt_pipe
  import bmt_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,

  // Run control
  input  logic                         host_pipe_start,
  input  logic                         host_pipe_step,
  input  logic                         host_pipe_stop,
  input  logic                         host_pipe_pc_load,
  input  logic [PC_W-1:0]              host_pipe_pc,
  input  logic [1:0]                   host_pipe_bp_en,
  input  logic [1:0][PC_W-1:0]         host_pipe_bp_pc,
  output logic                         pipe_host_running,
  output logic [PC_W-1:0]              pipe_host_pc,
  output run_event_t                   pipe_host_event,
  output fault_rec_t                   pipe_host_fault,

  // Debug access
  input  dbg_req_t                     host_pipe_dbg,
  output dbg_rsp_t                     pipe_host_dbg,

  // Instruction memory access while halted
  input  imem_req_t                    host_pipe_imem_req,
  output logic                         pipe_host_imem_ready,
  output logic                         pipe_host_imem_rvalid,
  output logic [63:0]                  pipe_host_imem_rdata,

  // Doorbells
  output db_update_t                   pipe_host_db_set,
  output db_update_t                   pipe_host_db_clr,
  input  logic [XLEN-1:0]              host_pipe_db_h2c,

  // Vector and mask register reads in ID
  output logic [5:0][VREG_IDX_W-1:0]   pipe_vrf_rd_idx,
  output logic [5:0][MREG_IDX_W-1:0]   pipe_vrf_mrd_idx,
  input  logic [5:0][VBYTES-1:0]       vrf_pipe_mrd_data,
  output dbg_req_t                     pipe_vrf_dbg,
  input  logic [63:0]                  vrf_pipe_dbg_rdata,

  // Register writes, seen for the scoreboard
  input  vreg_wr_t                     lsu_vrf_wr,
  input  vreg_wr_t                     valu_vrf_wr,
  input  vreg_wr_t                     ccu_vrf_wr,
  input  mreg_wr_t                     valu_vrf_mwr,
  input  sreg_wr_t                     lsu_pipe_sreg_wr,
  input  sreg_wr_t                     valu_pipe_sreg_wr,
  input  sreg_wr_t [1:0]               ccu_pipe_sreg_wr,

  // Slot micro-ops, valid in the cycle they issue
  output lsu_uop_t                     pipe_lsu_uop,
  output valu_uop_t                    pipe_valu_uop,
  output ccu_uop_t                     pipe_ccu_uop,
  output logic                         pipe_all_commit,
  input  logic                         lsu_pipe_ready,
  input  logic                         ccu_pipe_ready,
  input  logic [NUM_CRC_CTX-1:0]       ccu_pipe_ctx_inuse,
  input  logic [NUM_CRC_CTX-1:0]       ccu_pipe_ctx_wide,
  input  fault_t                       lsu_pipe_fault,
  input  fault_t                       ccu_pipe_fault,
  input  logic                         lsu_pipe_store_pending,

  // Trace
  output commit_t                      pipe_trace_commit,
  output sreg_wr_t                     pipe_trace_sreg_wr,

  output logic                         pipe_busy
);

endmodule

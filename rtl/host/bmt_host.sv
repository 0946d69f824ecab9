// Host port and run control

module bmt_host
  import bmt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter bit          LOOKASIDE  = 1'b0
) (
  input  logic                     clk,
  input  logic                     rst_n,

  input  logic [HOST_ID_W-1:0]     host_awid,
  input  logic [HOST_ADDR_W-1:0]   host_awaddr,
  input  logic [7:0]               host_awlen,
  input  logic [2:0]               host_awsize,
  input  logic [1:0]               host_awburst,
  input  logic                     host_awvalid,
  output logic                     host_awready,
  input  logic [HOST_DATA_W-1:0]   host_wdata,
  input  logic [HOST_DATA_W/8-1:0] host_wstrb,
  input  logic                     host_wlast,
  input  logic                     host_wvalid,
  output logic                     host_wready,
  output logic [HOST_ID_W-1:0]     host_bid,
  output logic [1:0]               host_bresp,
  output logic                     host_bvalid,
  input  logic                     host_bready,
  input  logic [HOST_ID_W-1:0]     host_arid,
  input  logic [HOST_ADDR_W-1:0]   host_araddr,
  input  logic [7:0]               host_arlen,
  input  logic [2:0]               host_arsize,
  input  logic [1:0]               host_arburst,
  input  logic                     host_arvalid,
  output logic                     host_arready,
  output logic [HOST_ID_W-1:0]     host_rid,
  output logic [HOST_DATA_W-1:0]   host_rdata,
  output logic [1:0]               host_rresp,
  output logic                     host_rlast,
  output logic                     host_rvalid,
  input  logic                     host_rready,

  // Core reset, held for CORE_RESET_CYCLES after CTRL.CORE_RESET
  output logic                     host_core_rst_n,

  // Data memory window slot
  output logic                     host_ldm_req_valid,
  input  logic                     ldm_host_req_ready,
  output ldm_req_t                 host_ldm_req,
  input  ldm_rsp_t                 ldm_host_rsp,

  // Instruction memory access while halted
  output imem_req_t                host_pipe_imem_req,
  input  logic                     pipe_host_imem_ready,
  input  logic                     pipe_host_imem_rvalid,
  input  logic [63:0]              pipe_host_imem_rdata,

  // Run control
  output logic                     host_pipe_start,
  output logic                     host_pipe_step,
  output logic                     host_pipe_stop,
  output logic                     host_pipe_pc_load,
  output logic [PC_W-1:0]          host_pipe_pc,
  output logic [1:0]               host_pipe_bp_en,
  output logic [1:0][PC_W-1:0]     host_pipe_bp_pc,
  input  logic                     pipe_host_running,
  input  logic [PC_W-1:0]          pipe_host_pc,
  input  run_event_t               pipe_host_event,
  input  fault_rec_t               pipe_host_fault,

  // Debug access
  output dbg_req_t                 host_pipe_dbg,
  input  dbg_rsp_t                 pipe_host_dbg,

  // Doorbells
  input  db_update_t               pipe_host_db_set,
  input  db_update_t               pipe_host_db_clr,
  output logic [XLEN-1:0]          host_pipe_db_h2c,

  input  logic                     core_host_busy,
  input  logic                     dma_host_err,
  input  logic                     job_host_done,
  output logic                     irq
);

endmodule

// Inline build

module bmt_dsp_inline
  import bmt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter int unsigned RING_BYTES = 131072
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // Host slave
  input  logic [HOST_ID_W-1:0]          host_awid,
  input  logic [HOST_ADDR_W-1:0]        host_awaddr,
  input  logic [7:0]                    host_awlen,
  input  logic [2:0]                    host_awsize,
  input  logic [1:0]                    host_awburst,
  input  logic                          host_awvalid,
  output logic                          host_awready,
  input  logic [HOST_DATA_W-1:0]        host_wdata,
  input  logic [HOST_DATA_W/8-1:0]      host_wstrb,
  input  logic                          host_wlast,
  input  logic                          host_wvalid,
  output logic                          host_wready,
  output logic [HOST_ID_W-1:0]          host_bid,
  output logic [1:0]                    host_bresp,
  output logic                          host_bvalid,
  input  logic                          host_bready,
  input  logic [HOST_ID_W-1:0]          host_arid,
  input  logic [HOST_ADDR_W-1:0]        host_araddr,
  input  logic [7:0]                    host_arlen,
  input  logic [2:0]                    host_arsize,
  input  logic [1:0]                    host_arburst,
  input  logic                          host_arvalid,
  output logic                          host_arready,
  output logic [HOST_ID_W-1:0]          host_rid,
  output logic [HOST_DATA_W-1:0]        host_rdata,
  output logic [1:0]                    host_rresp,
  output logic                          host_rlast,
  output logic                          host_rvalid,
  input  logic                          host_rready,

  // Memory master
  output logic [MEM_ID_W-1:0]           mem_awid,
  output logic [MEM_ADDR_W-1:0]         mem_awaddr,
  output logic [7:0]                    mem_awlen,
  output logic [2:0]                    mem_awsize,
  output logic [1:0]                    mem_awburst,
  output logic                          mem_awvalid,
  input  logic                          mem_awready,
  output logic [MEM_DATA_W-1:0]         mem_wdata,
  output logic [MEM_DATA_W/8-1:0]       mem_wstrb,
  output logic                          mem_wlast,
  output logic                          mem_wvalid,
  input  logic                          mem_wready,
  input  logic [MEM_ID_W-1:0]           mem_bid,
  input  logic [1:0]                    mem_bresp,
  input  logic                          mem_bvalid,
  output logic                          mem_bready,
  output logic [MEM_ID_W-1:0]           mem_arid,
  output logic [MEM_ADDR_W-1:0]         mem_araddr,
  output logic [7:0]                    mem_arlen,
  output logic [2:0]                    mem_arsize,
  output logic [1:0]                    mem_arburst,
  output logic                          mem_arvalid,
  input  logic                          mem_arready,
  input  logic [MEM_ID_W-1:0]           mem_rid,
  input  logic [MEM_DATA_W-1:0]         mem_rdata,
  input  logic [1:0]                    mem_rresp,
  input  logic                          mem_rlast,
  input  logic                          mem_rvalid,
  output logic                          mem_rready,

  // Ingress stream
  input  logic [STREAM_DATA_W-1:0]      rx_tdata,
  input  logic [STREAM_KEEP_W-1:0]      rx_tkeep,
  input  logic                          rx_tlast,
  input  logic [STREAM_USER_W-1:0]      rx_tuser,
  input  logic                          rx_tvalid,
  output logic                          rx_tready,

  // Egress stream
  output logic [STREAM_DATA_W-1:0]      tx_tdata,
  output logic [STREAM_KEEP_W-1:0]      tx_tkeep,
  output logic                          tx_tlast,
  output logic [STREAM_USER_W-1:0]      tx_tuser,
  output logic                          tx_tvalid,
  input  logic                          tx_tready,

  output logic                          irq
);

  logic        sync_rst_n;
  logic        core_rst_n;
  ring_state_t periph_core_ring;
  logic        periph_ldm_egr_valid;
  logic        ldm_periph_egr_ready;
  ldm_req_t    periph_ldm_egr_req;
  ldm_rsp_t    ldm_periph_egr_rsp;

  // Packet port
  logic                   periph_ldm_ing_valid;
  logic [DMEM_ADDR_W-1:0] periph_ldm_ing_addr;
  logic [VBYTES-1:0]      periph_ldm_ing_strb;
  logic [VLEN-1:0]        periph_ldm_ing_data;
  logic                   periph_core_busy;
  logic                   lsu_pkt_cmd_valid;
  logic                   pkt_lsu_cmd_ready;
  pktq_cmd_t              lsu_pkt_cmd;
  pktq_rsp_t              pkt_lsu_rsp;
  pkt_order_t             core_pkt_order;
  logic                   periph_core_age_valid;
  logic [SEQ_W-1:0]       periph_core_age_seq;
  bmt_pkt_pkg::pkt_release_t periph_release_unused;

  // The inline build has no periphery registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   host_periph_reg_wr_valid;
  logic [bmt_host_pkg::PERIPH_REG_IDX_W-1:0] host_periph_reg_wr_index;
  logic [HOST_DATA_W-1:0] host_periph_reg_wr_data;
  logic [HOST_DATA_W/8-1:0] host_periph_reg_wr_strb;
  logic [bmt_host_pkg::PERIPH_REG_IDX_W-1:0] host_periph_reg_rd_index;
  /* verilator lint_on UNUSEDSIGNAL */

  bmt_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_rst_n  (1'b1),
    .sync_rst_n (sync_rst_n)
  );

  bmt_core #(
    .DMEM_BYTES (DMEM_BYTES),
    .LOOKASIDE  (1'b0)
  ) u_core (
    .clk                  (clk),
    .rst_n                (sync_rst_n),
    .rst_async_n          (rst_n),
    .host_awid            (host_awid),
    .host_awaddr          (host_awaddr),
    .host_awlen           (host_awlen),
    .host_awsize          (host_awsize),
    .host_awburst         (host_awburst),
    .host_awvalid         (host_awvalid),
    .host_awready         (host_awready),
    .host_wdata           (host_wdata),
    .host_wstrb           (host_wstrb),
    .host_wlast           (host_wlast),
    .host_wvalid          (host_wvalid),
    .host_wready          (host_wready),
    .host_bid             (host_bid),
    .host_bresp           (host_bresp),
    .host_bvalid          (host_bvalid),
    .host_bready          (host_bready),
    .host_arid            (host_arid),
    .host_araddr          (host_araddr),
    .host_arlen           (host_arlen),
    .host_arsize          (host_arsize),
    .host_arburst         (host_arburst),
    .host_arvalid         (host_arvalid),
    .host_arready         (host_arready),
    .host_rid             (host_rid),
    .host_rdata           (host_rdata),
    .host_rresp           (host_rresp),
    .host_rlast           (host_rlast),
    .host_rvalid          (host_rvalid),
    .host_rready          (host_rready),
    .mem_awid             (mem_awid),
    .mem_awaddr           (mem_awaddr),
    .mem_awlen            (mem_awlen),
    .mem_awsize           (mem_awsize),
    .mem_awburst          (mem_awburst),
    .mem_awvalid          (mem_awvalid),
    .mem_awready          (mem_awready),
    .mem_wdata            (mem_wdata),
    .mem_wstrb            (mem_wstrb),
    .mem_wlast            (mem_wlast),
    .mem_wvalid           (mem_wvalid),
    .mem_wready           (mem_wready),
    .mem_bid              (mem_bid),
    .mem_bresp            (mem_bresp),
    .mem_bvalid           (mem_bvalid),
    .mem_bready           (mem_bready),
    .mem_arid             (mem_arid),
    .mem_araddr           (mem_araddr),
    .mem_arlen            (mem_arlen),
    .mem_arsize           (mem_arsize),
    .mem_arburst          (mem_arburst),
    .mem_arvalid          (mem_arvalid),
    .mem_arready          (mem_arready),
    .mem_rid              (mem_rid),
    .mem_rdata            (mem_rdata),
    .mem_rresp            (mem_rresp),
    .mem_rlast            (mem_rlast),
    .mem_rvalid           (mem_rvalid),
    .mem_rready           (mem_rready),
    .core_rst_n           (core_rst_n),
    .periph_ldm_ing_valid (periph_ldm_ing_valid),
    .periph_ldm_ing_addr  (periph_ldm_ing_addr),
    .periph_ldm_ing_strb  (periph_ldm_ing_strb),
    .periph_ldm_ing_data  (periph_ldm_ing_data),
    .periph_ldm_egr_valid (periph_ldm_egr_valid),
    .ldm_periph_egr_ready (ldm_periph_egr_ready),
    .periph_ldm_egr_req   (periph_ldm_egr_req),
    .ldm_periph_egr_rsp   (ldm_periph_egr_rsp),
    .periph_core_ring     (periph_core_ring),
    .periph_core_busy     (periph_core_busy),
    .lsu_pkt_cmd_valid    (lsu_pkt_cmd_valid),
    .pkt_lsu_cmd_ready    (pkt_lsu_cmd_ready),
    .lsu_pkt_cmd          (lsu_pkt_cmd),
    .pkt_lsu_rsp          (pkt_lsu_rsp),
    .core_pkt_order       (core_pkt_order),
    .periph_core_age_valid(periph_core_age_valid),
    .periph_core_age_seq  (periph_core_age_seq),
    .periph_host_job_done (1'b0),
    .periph_host_job_err  (1'b0),
    .host_periph_reg_wr_valid (host_periph_reg_wr_valid),
    .host_periph_reg_wr_index (host_periph_reg_wr_index),
    .host_periph_reg_wr_data  (host_periph_reg_wr_data),
    .host_periph_reg_wr_strb  (host_periph_reg_wr_strb),
    .host_periph_reg_rd_index (host_periph_reg_rd_index),
    .periph_host_reg_rd_data  ('0),
    .irq                  (irq)
  );

  bmt_pkt_port #(
    .DMEM_BYTES(DMEM_BYTES),
    .RING_BYTES(RING_BYTES)
  ) u_pkt (
    .clk              (clk),
    .rst_n            (sync_rst_n),
    .core_rst_n       (core_rst_n),
    .rx_tdata         (rx_tdata),
    .rx_tkeep         (rx_tkeep),
    .rx_tlast         (rx_tlast),
    .rx_tuser         (rx_tuser),
    .rx_tvalid        (rx_tvalid),
    .rx_tready        (rx_tready),
    .tx_tdata         (tx_tdata),
    .tx_tkeep         (tx_tkeep),
    .tx_tlast         (tx_tlast),
    .tx_tuser         (tx_tuser),
    .tx_tvalid        (tx_tvalid),
    .tx_tready        (tx_tready),
    .lsu_pkt_cmd_valid(lsu_pkt_cmd_valid),
    .pkt_lsu_cmd_ready(pkt_lsu_cmd_ready),
    .lsu_pkt_cmd      (lsu_pkt_cmd),
    .pkt_lsu_rsp      (pkt_lsu_rsp),
    .core_pkt_order   (core_pkt_order),
    .pkt_ldm_ing_valid(periph_ldm_ing_valid),
    .pkt_ldm_ing_addr (periph_ldm_ing_addr),
    .pkt_ldm_ing_strb (periph_ldm_ing_strb),
    .pkt_ldm_ing_data (periph_ldm_ing_data),
    .pkt_ldm_egr_valid(periph_ldm_egr_valid),
    .ldm_pkt_egr_ready(ldm_periph_egr_ready),
    .pkt_ldm_egr_req  (periph_ldm_egr_req),
    .ldm_pkt_egr_rsp  (ldm_periph_egr_rsp),
    .pkt_core_ring    (periph_core_ring),
    .pkt_core_busy    (periph_core_busy),
    .pkt_core_age_valid(periph_core_age_valid),
    .pkt_core_age_seq  (periph_core_age_seq),
    .pkt_job_release   (periph_release_unused)
  );

endmodule

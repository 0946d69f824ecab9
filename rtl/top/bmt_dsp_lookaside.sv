// Lookaside build

module bmt_dsp_lookaside
  import bmt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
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

  output logic                          irq
);

  logic                   sync_rst_n;
  logic                   core_rst_n;
  ring_state_t            periph_core_ring;
  logic                   periph_core_busy;
  logic                   periph_core_age_valid;
  logic [SEQ_W-1:0]       periph_core_age_seq;
  logic                   periph_ldm_ing_valid;
  logic [DMEM_ADDR_W-1:0] periph_ldm_ing_addr;
  logic [VBYTES-1:0]      periph_ldm_ing_strb;
  logic [VLEN-1:0]        periph_ldm_ing_data;
  logic                   periph_ldm_egr_valid;
  logic                   ldm_periph_egr_ready;
  ldm_req_t               periph_ldm_egr_req;
  ldm_rsp_t               ldm_periph_egr_rsp;

  // Queue instructions
  logic                   lsu_pkt_cmd_valid;
  logic                   pkt_lsu_cmd_ready;
  pktq_cmd_t              lsu_pkt_cmd;
  pktq_rsp_t              pkt_lsu_rsp;
  pkt_order_t             core_pkt_order;

  // Job DMA registers and events
  logic                   host_periph_reg_wr_valid;
  logic [bmt_host_pkg::PERIPH_REG_IDX_W-1:0] host_periph_reg_wr_index;
  logic [HOST_DATA_W-1:0] host_periph_reg_wr_data;
  logic [HOST_DATA_W/8-1:0] host_periph_reg_wr_strb;
  logic [bmt_host_pkg::PERIPH_REG_IDX_W-1:0] host_periph_reg_rd_index;
  logic [HOST_DATA_W-1:0] periph_host_reg_rd_data;
  logic                   periph_host_job_done;
  logic                   periph_host_job_err;

  // Table DMA side of the arbiter
  logic [MEM_ID_W-1:0]     dma_arb_awid;
  logic [MEM_ADDR_W-1:0]   dma_arb_awaddr;
  logic [7:0]              dma_arb_awlen;
  logic [2:0]              dma_arb_awsize;
  logic [1:0]              dma_arb_awburst;
  logic                    dma_arb_awvalid;
  logic                    arb_dma_awready;
  logic [MEM_DATA_W-1:0]   dma_arb_wdata;
  logic [MEM_DATA_W/8-1:0] dma_arb_wstrb;
  logic                    dma_arb_wlast;
  logic                    dma_arb_wvalid;
  logic                    arb_dma_wready;
  logic [MEM_ID_W-1:0]     arb_dma_bid;
  logic [1:0]              arb_dma_bresp;
  logic                    arb_dma_bvalid;
  logic                    dma_arb_bready;
  logic [MEM_ID_W-1:0]     dma_arb_arid;
  logic [MEM_ADDR_W-1:0]   dma_arb_araddr;
  logic [7:0]              dma_arb_arlen;
  logic [2:0]              dma_arb_arsize;
  logic [1:0]              dma_arb_arburst;
  logic                    dma_arb_arvalid;
  logic                    arb_dma_arready;
  logic [MEM_ID_W-1:0]     arb_dma_rid;
  logic [1:0]              arb_dma_rresp;
  logic                    arb_dma_rlast;
  logic                    arb_dma_rvalid;
  logic                    dma_arb_rready;

  // Job DMA side of the arbiter
  logic                    job_arb_arvalid;
  logic                    arb_job_arready;
  logic [MEM_ID_W-1:0]     job_arb_arid;
  logic [MEM_ADDR_W-1:0]   job_arb_araddr;
  logic [7:0]              job_arb_arlen;
  logic                    arb_job_rvalid;
  logic                    job_arb_rready;
  logic                    job_arb_awvalid;
  logic                    arb_job_awready;
  logic [MEM_ID_W-1:0]     job_arb_awid;
  logic [MEM_ADDR_W-1:0]   job_arb_awaddr;
  logic [7:0]              job_arb_awlen;
  logic [MEM_DATA_W-1:0]   job_arb_wdata;
  logic [MEM_DATA_W/8-1:0] job_arb_wstrb;
  logic                    job_arb_wlast;
  logic                    job_arb_wvalid;
  logic                    arb_job_wready;
  logic                    arb_job_bvalid;
  logic                    job_arb_bready;

  bmt_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_rst_n  (1'b1),
    .sync_rst_n (sync_rst_n)
  );

  bmt_core #(
    .DMEM_BYTES (DMEM_BYTES),
    .LOOKASIDE  (1'b1)
  ) u_core (
    .clk                      (clk),
    .rst_n                    (sync_rst_n),
    .rst_async_n              (rst_n),
    .host_awid                (host_awid),
    .host_awaddr              (host_awaddr),
    .host_awlen               (host_awlen),
    .host_awsize              (host_awsize),
    .host_awburst             (host_awburst),
    .host_awvalid             (host_awvalid),
    .host_awready             (host_awready),
    .host_wdata               (host_wdata),
    .host_wstrb               (host_wstrb),
    .host_wlast               (host_wlast),
    .host_wvalid              (host_wvalid),
    .host_wready              (host_wready),
    .host_bid                 (host_bid),
    .host_bresp               (host_bresp),
    .host_bvalid              (host_bvalid),
    .host_bready              (host_bready),
    .host_arid                (host_arid),
    .host_araddr              (host_araddr),
    .host_arlen               (host_arlen),
    .host_arsize              (host_arsize),
    .host_arburst             (host_arburst),
    .host_arvalid             (host_arvalid),
    .host_arready             (host_arready),
    .host_rid                 (host_rid),
    .host_rdata               (host_rdata),
    .host_rresp               (host_rresp),
    .host_rlast               (host_rlast),
    .host_rvalid              (host_rvalid),
    .host_rready              (host_rready),
    .mem_awid                 (dma_arb_awid),
    .mem_awaddr               (dma_arb_awaddr),
    .mem_awlen                (dma_arb_awlen),
    .mem_awsize               (dma_arb_awsize),
    .mem_awburst              (dma_arb_awburst),
    .mem_awvalid              (dma_arb_awvalid),
    .mem_awready              (arb_dma_awready),
    .mem_wdata                (dma_arb_wdata),
    .mem_wstrb                (dma_arb_wstrb),
    .mem_wlast                (dma_arb_wlast),
    .mem_wvalid               (dma_arb_wvalid),
    .mem_wready               (arb_dma_wready),
    .mem_bid                  (arb_dma_bid),
    .mem_bresp                (arb_dma_bresp),
    .mem_bvalid               (arb_dma_bvalid),
    .mem_bready               (dma_arb_bready),
    .mem_arid                 (dma_arb_arid),
    .mem_araddr               (dma_arb_araddr),
    .mem_arlen                (dma_arb_arlen),
    .mem_arsize               (dma_arb_arsize),
    .mem_arburst              (dma_arb_arburst),
    .mem_arvalid              (dma_arb_arvalid),
    .mem_arready              (arb_dma_arready),
    .mem_rid                  (arb_dma_rid),
    .mem_rdata                (mem_rdata),
    .mem_rresp                (arb_dma_rresp),
    .mem_rlast                (arb_dma_rlast),
    .mem_rvalid               (arb_dma_rvalid),
    .mem_rready               (dma_arb_rready),
    .core_rst_n               (core_rst_n),
    .periph_ldm_ing_valid     (periph_ldm_ing_valid),
    .periph_ldm_ing_addr      (periph_ldm_ing_addr),
    .periph_ldm_ing_strb      (periph_ldm_ing_strb),
    .periph_ldm_ing_data      (periph_ldm_ing_data),
    .periph_ldm_egr_valid     (periph_ldm_egr_valid),
    .ldm_periph_egr_ready     (ldm_periph_egr_ready),
    .periph_ldm_egr_req       (periph_ldm_egr_req),
    .ldm_periph_egr_rsp       (ldm_periph_egr_rsp),
    .periph_core_ring         (periph_core_ring),
    .periph_core_busy         (periph_core_busy),
    .periph_core_age_valid    (periph_core_age_valid),
    .periph_core_age_seq      (periph_core_age_seq),
    .lsu_pkt_cmd_valid        (lsu_pkt_cmd_valid),
    .pkt_lsu_cmd_ready        (pkt_lsu_cmd_ready),
    .lsu_pkt_cmd              (lsu_pkt_cmd),
    .pkt_lsu_rsp              (pkt_lsu_rsp),
    .core_pkt_order           (core_pkt_order),
    .periph_host_job_done     (periph_host_job_done),
    .periph_host_job_err      (periph_host_job_err),
    .host_periph_reg_wr_valid (host_periph_reg_wr_valid),
    .host_periph_reg_wr_index (host_periph_reg_wr_index),
    .host_periph_reg_wr_data  (host_periph_reg_wr_data),
    .host_periph_reg_wr_strb  (host_periph_reg_wr_strb),
    .host_periph_reg_rd_index (host_periph_reg_rd_index),
    .periph_host_reg_rd_data  (periph_host_reg_rd_data),
    .irq                      (irq)
  );

  bmt_job_dma #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_job (
    .clk                   (clk),
    .rst_n                 (sync_rst_n),
    .core_rst_n            (core_rst_n),
    .host_job_reg_wr_valid (host_periph_reg_wr_valid),
    .host_job_reg_wr_index (host_periph_reg_wr_index),
    .host_job_reg_wr_data  (host_periph_reg_wr_data),
    .host_job_reg_wr_strb  (host_periph_reg_wr_strb),
    .host_job_reg_rd_index (host_periph_reg_rd_index),
    .job_host_reg_rd_data  (periph_host_reg_rd_data),
    .job_host_done         (periph_host_job_done),
    .job_host_err          (periph_host_job_err),
    .lsu_pkt_cmd_valid     (lsu_pkt_cmd_valid),
    .pkt_lsu_cmd_ready     (pkt_lsu_cmd_ready),
    .lsu_pkt_cmd           (lsu_pkt_cmd),
    .pkt_lsu_rsp           (pkt_lsu_rsp),
    .core_pkt_order        (core_pkt_order),
    .job_ldm_ing_valid     (periph_ldm_ing_valid),
    .job_ldm_ing_addr      (periph_ldm_ing_addr),
    .job_ldm_ing_strb      (periph_ldm_ing_strb),
    .job_ldm_ing_data      (periph_ldm_ing_data),
    .job_ldm_egr_valid     (periph_ldm_egr_valid),
    .ldm_job_egr_ready     (ldm_periph_egr_ready),
    .job_ldm_egr_req       (periph_ldm_egr_req),
    .ldm_job_egr_rsp       (ldm_periph_egr_rsp),
    .job_core_ring         (periph_core_ring),
    .job_core_busy         (periph_core_busy),
    .job_core_age_valid    (periph_core_age_valid),
    .job_core_age_seq      (periph_core_age_seq),
    .job_mem_arvalid       (job_arb_arvalid),
    .mem_job_arready       (arb_job_arready),
    .job_mem_arid          (job_arb_arid),
    .job_mem_araddr        (job_arb_araddr),
    .job_mem_arlen         (job_arb_arlen),
    .mem_job_rvalid        (arb_job_rvalid),
    .job_mem_rready        (job_arb_rready),
    .mem_job_rid           (mem_rid),
    .mem_job_rdata         (mem_rdata),
    .mem_job_rresp         (mem_rresp),
    .mem_job_rlast         (mem_rlast),
    .job_mem_awvalid       (job_arb_awvalid),
    .mem_job_awready       (arb_job_awready),
    .job_mem_awid          (job_arb_awid),
    .job_mem_awaddr        (job_arb_awaddr),
    .job_mem_awlen         (job_arb_awlen),
    .job_mem_wdata         (job_arb_wdata),
    .job_mem_wstrb         (job_arb_wstrb),
    .job_mem_wlast         (job_arb_wlast),
    .job_mem_wvalid        (job_arb_wvalid),
    .mem_job_wready        (arb_job_wready),
    .mem_job_bvalid        (arb_job_bvalid),
    .job_mem_bready        (job_arb_bready),
    .mem_job_bid           (mem_bid),
    .mem_job_bresp         (mem_bresp)
  );

  bmt_mem_arb u_arb (
    .clk               (clk),
    .rst_n             (sync_rst_n),
    .core_rst_n        (core_rst_n),
    .dma_arb_awid      (dma_arb_awid),
    .dma_arb_awaddr    (dma_arb_awaddr),
    .dma_arb_awlen     (dma_arb_awlen),
    .dma_arb_awsize    (dma_arb_awsize),
    .dma_arb_awburst   (dma_arb_awburst),
    .dma_arb_awvalid   (dma_arb_awvalid),
    .arb_dma_awready   (arb_dma_awready),
    .dma_arb_wdata     (dma_arb_wdata),
    .dma_arb_wstrb     (dma_arb_wstrb),
    .dma_arb_wlast     (dma_arb_wlast),
    .dma_arb_wvalid    (dma_arb_wvalid),
    .arb_dma_wready    (arb_dma_wready),
    .arb_dma_bid       (arb_dma_bid),
    .arb_dma_bresp     (arb_dma_bresp),
    .arb_dma_bvalid    (arb_dma_bvalid),
    .dma_arb_bready    (dma_arb_bready),
    .dma_arb_arid      (dma_arb_arid),
    .dma_arb_araddr    (dma_arb_araddr),
    .dma_arb_arlen     (dma_arb_arlen),
    .dma_arb_arsize    (dma_arb_arsize),
    .dma_arb_arburst   (dma_arb_arburst),
    .dma_arb_arvalid   (dma_arb_arvalid),
    .arb_dma_arready   (arb_dma_arready),
    .arb_dma_rid       (arb_dma_rid),
    .arb_dma_rresp     (arb_dma_rresp),
    .arb_dma_rlast     (arb_dma_rlast),
    .arb_dma_rvalid    (arb_dma_rvalid),
    .dma_arb_rready    (dma_arb_rready),
    .job_arb_arvalid   (job_arb_arvalid),
    .arb_job_arready   (arb_job_arready),
    .job_arb_arid      (job_arb_arid),
    .job_arb_araddr    (job_arb_araddr),
    .job_arb_arlen     (job_arb_arlen),
    .arb_job_rvalid    (arb_job_rvalid),
    .job_arb_rready    (job_arb_rready),
    .job_arb_awvalid   (job_arb_awvalid),
    .arb_job_awready   (arb_job_awready),
    .job_arb_awid      (job_arb_awid),
    .job_arb_awaddr    (job_arb_awaddr),
    .job_arb_awlen     (job_arb_awlen),
    .job_arb_wdata     (job_arb_wdata),
    .job_arb_wstrb     (job_arb_wstrb),
    .job_arb_wlast     (job_arb_wlast),
    .job_arb_wvalid    (job_arb_wvalid),
    .arb_job_wready    (arb_job_wready),
    .arb_job_bvalid    (arb_job_bvalid),
    .job_arb_bready    (job_arb_bready),
    .mem_awid          (mem_awid),
    .mem_awaddr        (mem_awaddr),
    .mem_awlen         (mem_awlen),
    .mem_awsize        (mem_awsize),
    .mem_awburst       (mem_awburst),
    .mem_awvalid       (mem_awvalid),
    .mem_awready       (mem_awready),
    .mem_wdata         (mem_wdata),
    .mem_wstrb         (mem_wstrb),
    .mem_wlast         (mem_wlast),
    .mem_wvalid        (mem_wvalid),
    .mem_wready        (mem_wready),
    .mem_bid           (mem_bid),
    .mem_bresp         (mem_bresp),
    .mem_bvalid        (mem_bvalid),
    .mem_bready        (mem_bready),
    .mem_arid          (mem_arid),
    .mem_araddr        (mem_araddr),
    .mem_arlen         (mem_arlen),
    .mem_arsize        (mem_arsize),
    .mem_arburst       (mem_arburst),
    .mem_arvalid       (mem_arvalid),
    .mem_arready       (mem_arready),
    .mem_rid           (mem_rid),
    .mem_rresp         (mem_rresp),
    .mem_rlast         (mem_rlast),
    .mem_rvalid        (mem_rvalid),
    .mem_rready        (mem_rready)
  );

endmodule

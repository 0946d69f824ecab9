// Job DMA unit bench top with the memory master arbiter

// The job DMA and the table DMA's memory port meet in the arbiter as in the lookaside build.
// The memory master keeps the job DMA's port names, so that the bench drives the arbiter's
// port in their place; the table DMA's port is driven from its core side by the bench.
// Without the arbiter the job DMA drives the memory master alone, as for its rate figures.
module bmt_job_unit
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
  import bmt_job_pkg::*;
  import bmt_dma_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter bit          ARBITER    = 1'b1
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       core_rst_n,

  // Host registers
  input  logic                       host_job_reg_wr_valid,
  input  logic [JOB_REG_IDX_W-1:0]   host_job_reg_wr_index,
  input  logic [HOST_DATA_W-1:0]     host_job_reg_wr_data,
  input  logic [HOST_DATA_W/8-1:0]   host_job_reg_wr_strb,
  input  logic [JOB_REG_IDX_W-1:0]   host_job_reg_rd_index,
  output logic [HOST_DATA_W-1:0]     job_host_reg_rd_data,
  output logic                       job_host_done,
  output logic                       job_host_err,

  // Queue instructions
  input  logic                       lsu_pkt_cmd_valid,
  output logic                       pkt_lsu_cmd_ready,
  input  pktq_cmd_t                  lsu_pkt_cmd,
  output pktq_rsp_t                  pkt_lsu_rsp,
  input  pkt_order_t                 core_pkt_order,

  // Data memory
  output logic                       job_ldm_ing_valid,
  output logic [DMEM_ADDR_W-1:0]     job_ldm_ing_addr,
  output logic [VBYTES-1:0]          job_ldm_ing_strb,
  output logic [VLEN-1:0]            job_ldm_ing_data,
  output logic                       job_ldm_egr_valid,
  input  logic                       ldm_job_egr_ready,
  output ldm_req_t                   job_ldm_egr_req,
  input  ldm_rsp_t                   ldm_job_egr_rsp,
  output ring_state_t                job_core_ring,
  output logic                       job_core_busy,
  output logic                       job_core_age_valid,
  output logic [SEQ_W-1:0]           job_core_age_seq,

  // Table DMA core side
  input  logic                       tdma_ar_valid,
  input  logic [DMA_RD_ID_W-1:0]     tdma_ar_id,
  input  logic [MEM_ADDR_W-1:0]      tdma_ar_addr,
  input  logic [DMA_ALEN_W-1:0]      tdma_ar_len,
  output logic                       tdma_ar_ready,
  output logic                       tdma_rd_id_avail,
  output logic [DMA_RD_ID_W-1:0]     tdma_rd_id_free,
  output logic                       tdma_r_valid,
  input  logic                       tdma_aw_valid,
  input  logic [DMA_WR_ID_W-1:0]     tdma_aw_id,
  input  logic [MEM_ADDR_W-1:0]      tdma_aw_addr,
  input  logic [DMA_ALEN_W-1:0]      tdma_aw_len,
  output logic                       tdma_aw_ready,
  output logic                       tdma_wr_id_avail,
  output logic [DMA_WR_ID_W-1:0]     tdma_wr_id_free,
  input  logic                       tdma_w_valid,
  input  logic [MEM_DATA_W-1:0]      tdma_w_data,
  input  logic [DMA_BEAT_BYTES-1:0]  tdma_w_strb,
  output logic                       tdma_w_ready,
  output logic                       tdma_b_valid,
  output logic                       tdma_flush,

  // Requests held in the registers ahead of the arbiter
  output logic                       probe_job_ar_valid,
  output logic [MEM_ID_W-1:0]        probe_job_ar_id,
  output logic [MEM_ADDR_W-1:0]      probe_job_ar_addr,
  output logic                       probe_job_aw_valid,
  output logic [MEM_ID_W-1:0]        probe_job_aw_id,
  output logic [MEM_ADDR_W-1:0]      probe_job_aw_addr,
  output logic                       probe_tdma_ar_valid,
  output logic [MEM_ADDR_W-1:0]      probe_tdma_ar_addr,
  output logic                       probe_tdma_aw_valid,
  output logic [MEM_ADDR_W-1:0]      probe_tdma_aw_addr,
  output logic                       probe_tdma_w_valid,

  // Memory master of the arbiter
  output logic                       job_mem_arvalid,
  input  logic                       mem_job_arready,
  output logic [MEM_ID_W-1:0]        job_mem_arid,
  output logic [MEM_ADDR_W-1:0]      job_mem_araddr,
  output logic [7:0]                 job_mem_arlen,
  input  logic                       mem_job_rvalid,
  output logic                       job_mem_rready,
  input  logic [MEM_ID_W-1:0]        mem_job_rid,
  input  logic [MEM_DATA_W-1:0]      mem_job_rdata,
  input  logic [1:0]                 mem_job_rresp,
  input  logic                       mem_job_rlast,
  output logic                       job_mem_awvalid,
  input  logic                       mem_job_awready,
  output logic [MEM_ID_W-1:0]        job_mem_awid,
  output logic [MEM_ADDR_W-1:0]      job_mem_awaddr,
  output logic [7:0]                 job_mem_awlen,
  output logic [MEM_DATA_W-1:0]      job_mem_wdata,
  output logic [MEM_DATA_W/8-1:0]    job_mem_wstrb,
  output logic                       job_mem_wlast,
  output logic                       job_mem_wvalid,
  input  logic                       mem_job_wready,
  input  logic                       mem_job_bvalid,
  output logic                       job_mem_bready,
  input  logic [MEM_ID_W-1:0]        mem_job_bid,
  input  logic [1:0]                 mem_job_bresp
);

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
  logic                    tdma_live_q;
  logic [DMA_RD_ID_W-1:0]  tdma_r_id;
  logic [MEM_DATA_W-1:0]   tdma_r_data;
  logic [1:0]              tdma_r_resp;
  logic [DMA_WR_ID_W-1:0]  tdma_b_id;
  logic [1:0]              tdma_b_resp;

  bmt_job_dma #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_job (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .core_rst_n            (core_rst_n),
    .host_job_reg_wr_valid (host_job_reg_wr_valid),
    .host_job_reg_wr_index (host_job_reg_wr_index),
    .host_job_reg_wr_data  (host_job_reg_wr_data),
    .host_job_reg_wr_strb  (host_job_reg_wr_strb),
    .host_job_reg_rd_index (host_job_reg_rd_index),
    .job_host_reg_rd_data  (job_host_reg_rd_data),
    .job_host_done         (job_host_done),
    .job_host_err          (job_host_err),
    .lsu_pkt_cmd_valid     (lsu_pkt_cmd_valid),
    .pkt_lsu_cmd_ready     (pkt_lsu_cmd_ready),
    .lsu_pkt_cmd           (lsu_pkt_cmd),
    .pkt_lsu_rsp           (pkt_lsu_rsp),
    .core_pkt_order        (core_pkt_order),
    .job_ldm_ing_valid     (job_ldm_ing_valid),
    .job_ldm_ing_addr      (job_ldm_ing_addr),
    .job_ldm_ing_strb      (job_ldm_ing_strb),
    .job_ldm_ing_data      (job_ldm_ing_data),
    .job_ldm_egr_valid     (job_ldm_egr_valid),
    .ldm_job_egr_ready     (ldm_job_egr_ready),
    .job_ldm_egr_req       (job_ldm_egr_req),
    .ldm_job_egr_rsp       (ldm_job_egr_rsp),
    .job_core_ring         (job_core_ring),
    .job_core_busy         (job_core_busy),
    .job_core_age_valid    (job_core_age_valid),
    .job_core_age_seq      (job_core_age_seq),
    .job_mem_arvalid       (job_arb_arvalid),
    .mem_job_arready       (arb_job_arready),
    .job_mem_arid          (job_arb_arid),
    .job_mem_araddr        (job_arb_araddr),
    .job_mem_arlen         (job_arb_arlen),
    .mem_job_rvalid        (arb_job_rvalid),
    .job_mem_rready        (job_arb_rready),
    .mem_job_rid           (mem_job_rid),
    .mem_job_rdata         (mem_job_rdata),
    .mem_job_rresp         (mem_job_rresp),
    .mem_job_rlast         (mem_job_rlast),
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
    .mem_job_bid           (mem_job_bid),
    .mem_job_bresp         (mem_job_bresp)
  );

  if (ARBITER) begin : g_arbiter
    // The table DMA learns of the core reset through its own flop, as in the DMA
    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        tdma_live_q <= 1'b0;
      end else begin
        tdma_live_q <= 1'b1;
      end
    end

    bmt_dma_axi #(
      .DROP_HELD(1'b1)
    ) u_tdma (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_axi_live  (tdma_live_q),
      .rd_axi_ar_valid(tdma_ar_valid),
      .rd_axi_ar_id   (tdma_ar_id),
      .rd_axi_ar_addr (tdma_ar_addr),
      .rd_axi_ar_len  (tdma_ar_len),
      .axi_rd_ar_ready(tdma_ar_ready),
      .axi_rd_id_avail(tdma_rd_id_avail),
      .axi_rd_id_free (tdma_rd_id_free),
      .axi_rd_r_valid (tdma_r_valid),
      .axi_rd_r_id    (tdma_r_id),
      .axi_rd_r_data  (tdma_r_data),
      .axi_rd_r_resp  (tdma_r_resp),
      .rd_axi_r_ready (1'b1),
      .wr_axi_aw_valid(tdma_aw_valid),
      .wr_axi_aw_id   (tdma_aw_id),
      .wr_axi_aw_addr (tdma_aw_addr),
      .wr_axi_aw_len  (tdma_aw_len),
      .axi_wr_aw_ready(tdma_aw_ready),
      .axi_wr_id_avail(tdma_wr_id_avail),
      .axi_wr_id_free (tdma_wr_id_free),
      .wr_axi_w_valid (tdma_w_valid),
      .wr_axi_w_data  (tdma_w_data),
      .wr_axi_w_strb  (tdma_w_strb),
      .axi_wr_w_ready (tdma_w_ready),
      .axi_wr_b_valid (tdma_b_valid),
      .axi_wr_b_id    (tdma_b_id),
      .axi_wr_b_resp  (tdma_b_resp),
      .axi_all_flush  (tdma_flush),
      .mem_awid       (dma_arb_awid),
      .mem_awaddr     (dma_arb_awaddr),
      .mem_awlen      (dma_arb_awlen),
      .mem_awsize     (dma_arb_awsize),
      .mem_awburst    (dma_arb_awburst),
      .mem_awvalid    (dma_arb_awvalid),
      .mem_awready    (arb_dma_awready),
      .mem_wdata      (dma_arb_wdata),
      .mem_wstrb      (dma_arb_wstrb),
      .mem_wlast      (dma_arb_wlast),
      .mem_wvalid     (dma_arb_wvalid),
      .mem_wready     (arb_dma_wready),
      .mem_bid        (arb_dma_bid),
      .mem_bresp      (arb_dma_bresp),
      .mem_bvalid     (arb_dma_bvalid),
      .mem_bready     (dma_arb_bready),
      .mem_arid       (dma_arb_arid),
      .mem_araddr     (dma_arb_araddr),
      .mem_arlen      (dma_arb_arlen),
      .mem_arsize     (dma_arb_arsize),
      .mem_arburst    (dma_arb_arburst),
      .mem_arvalid    (dma_arb_arvalid),
      .mem_arready    (arb_dma_arready),
      .mem_rid        (arb_dma_rid),
      .mem_rdata      (mem_job_rdata),
      .mem_rresp      (arb_dma_rresp),
      .mem_rlast      (arb_dma_rlast),
      .mem_rvalid     (arb_dma_rvalid),
      .mem_rready     (dma_arb_rready)
    );

    bmt_mem_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .dma_arb_awid    (dma_arb_awid),
      .dma_arb_awaddr  (dma_arb_awaddr),
      .dma_arb_awlen   (dma_arb_awlen),
      .dma_arb_awsize  (dma_arb_awsize),
      .dma_arb_awburst (dma_arb_awburst),
      .dma_arb_awvalid (dma_arb_awvalid),
      .arb_dma_awready (arb_dma_awready),
      .dma_arb_wdata   (dma_arb_wdata),
      .dma_arb_wstrb   (dma_arb_wstrb),
      .dma_arb_wlast   (dma_arb_wlast),
      .dma_arb_wvalid  (dma_arb_wvalid),
      .arb_dma_wready  (arb_dma_wready),
      .arb_dma_bid     (arb_dma_bid),
      .arb_dma_bresp   (arb_dma_bresp),
      .arb_dma_bvalid  (arb_dma_bvalid),
      .dma_arb_bready  (dma_arb_bready),
      .dma_arb_arid    (dma_arb_arid),
      .dma_arb_araddr  (dma_arb_araddr),
      .dma_arb_arlen   (dma_arb_arlen),
      .dma_arb_arsize  (dma_arb_arsize),
      .dma_arb_arburst (dma_arb_arburst),
      .dma_arb_arvalid (dma_arb_arvalid),
      .arb_dma_arready (arb_dma_arready),
      .arb_dma_rid     (arb_dma_rid),
      .arb_dma_rresp   (arb_dma_rresp),
      .arb_dma_rlast   (arb_dma_rlast),
      .arb_dma_rvalid  (arb_dma_rvalid),
      .dma_arb_rready  (dma_arb_rready),
      .job_arb_arvalid (job_arb_arvalid),
      .arb_job_arready (arb_job_arready),
      .job_arb_arid    (job_arb_arid),
      .job_arb_araddr  (job_arb_araddr),
      .job_arb_arlen   (job_arb_arlen),
      .arb_job_rvalid  (arb_job_rvalid),
      .job_arb_rready  (job_arb_rready),
      .job_arb_awvalid (job_arb_awvalid),
      .arb_job_awready (arb_job_awready),
      .job_arb_awid    (job_arb_awid),
      .job_arb_awaddr  (job_arb_awaddr),
      .job_arb_awlen   (job_arb_awlen),
      .job_arb_wdata   (job_arb_wdata),
      .job_arb_wstrb   (job_arb_wstrb),
      .job_arb_wlast   (job_arb_wlast),
      .job_arb_wvalid  (job_arb_wvalid),
      .arb_job_wready  (arb_job_wready),
      .arb_job_bvalid  (arb_job_bvalid),
      .job_arb_bready  (job_arb_bready),
      .mem_awid        (job_mem_awid),
      .mem_awaddr      (job_mem_awaddr),
      .mem_awlen       (job_mem_awlen),
      .mem_awsize      (),
      .mem_awburst     (),
      .mem_awvalid     (job_mem_awvalid),
      .mem_awready     (mem_job_awready),
      .mem_wdata       (job_mem_wdata),
      .mem_wstrb       (job_mem_wstrb),
      .mem_wlast       (job_mem_wlast),
      .mem_wvalid      (job_mem_wvalid),
      .mem_wready      (mem_job_wready),
      .mem_bid         (mem_job_bid),
      .mem_bresp       (mem_job_bresp),
      .mem_bvalid      (mem_job_bvalid),
      .mem_bready      (job_mem_bready),
      .mem_arid        (job_mem_arid),
      .mem_araddr      (job_mem_araddr),
      .mem_arlen       (job_mem_arlen),
      .mem_arsize      (),
      .mem_arburst     (),
      .mem_arvalid     (job_mem_arvalid),
      .mem_arready     (mem_job_arready),
      .mem_rid         (mem_job_rid),
      .mem_rresp       (mem_job_rresp),
      .mem_rlast       (mem_job_rlast),
      .mem_rvalid      (mem_job_rvalid),
      .mem_rready      (job_mem_rready)
    );

    assign probe_tdma_ar_valid = u_tdma.u_drain.arvalid_q;
    assign probe_tdma_ar_addr = u_tdma.u_drain.mem_araddr;
    assign probe_tdma_aw_valid = u_tdma.u_drain.awvalid_q;
    assign probe_tdma_aw_addr = u_tdma.u_drain.mem_awaddr;
    assign probe_tdma_w_valid = dma_arb_wvalid;
  end else begin : g_alone
    assign job_mem_arvalid = job_arb_arvalid;
    assign arb_job_arready = mem_job_arready;
    assign job_mem_arid = job_arb_arid;
    assign job_mem_araddr = job_arb_araddr;
    assign job_mem_arlen = job_arb_arlen;
    assign arb_job_rvalid = mem_job_rvalid;
    assign job_mem_rready = job_arb_rready;
    assign job_mem_awvalid = job_arb_awvalid;
    assign arb_job_awready = mem_job_awready;
    assign job_mem_awid = job_arb_awid;
    assign job_mem_awaddr = job_arb_awaddr;
    assign job_mem_awlen = job_arb_awlen;
    assign job_mem_wdata = job_arb_wdata;
    assign job_mem_wstrb = job_arb_wstrb;
    assign job_mem_wlast = job_arb_wlast;
    assign job_mem_wvalid = job_arb_wvalid;
    assign arb_job_wready = mem_job_wready;
    assign arb_job_bvalid = mem_job_bvalid;
    assign job_mem_bready = job_arb_bready;
    assign tdma_ar_ready = 1'b0;
    assign tdma_rd_id_avail = 1'b0;
    assign tdma_rd_id_free = '0;
    assign tdma_r_valid = 1'b0;
    assign tdma_aw_ready = 1'b0;
    assign tdma_wr_id_avail = 1'b0;
    assign tdma_wr_id_free = '0;
    assign tdma_w_ready = 1'b0;
    assign tdma_b_valid = 1'b0;
    assign tdma_flush = 1'b0;
    assign probe_tdma_ar_valid = 1'b0;
    assign probe_tdma_ar_addr = '0;
    assign probe_tdma_aw_valid = 1'b0;
    assign probe_tdma_aw_addr = '0;
    assign probe_tdma_w_valid = 1'b0;
  end

  // Probe the address registers ahead of the arbiter
  assign probe_job_ar_valid = u_job.u_drain.arvalid_q;
  assign probe_job_ar_id = u_job.u_drain.mem_arid;
  assign probe_job_ar_addr = u_job.u_drain.mem_araddr;
  assign probe_job_aw_valid = u_job.u_drain.awvalid_q;
  assign probe_job_aw_id = u_job.u_drain.mem_awid;
  assign probe_job_aw_addr = u_job.u_drain.mem_awaddr;

endmodule

// Job DMA of the lookaside build

module bmt_job_dma
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
  import bmt_job_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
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

  // Queue instructions from the load-store unit
  input  logic                       lsu_pkt_cmd_valid,
  output logic                       pkt_lsu_cmd_ready,
  input  pktq_cmd_t                  lsu_pkt_cmd,
  output pktq_rsp_t                  pkt_lsu_rsp,
  input  pkt_order_t                 core_pkt_order,

  // Data memory: ring writes and egress reads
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

  // Memory master, through the arbiter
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

  // Ring settings
  logic [JOB_BEAT_ADDR_W-1:0] regs_all_jq_base;
  logic [JOB_SIZE_W-1:0]      regs_all_jq_size;
  logic [JOB_IDX_W-1:0]       regs_fetch_jq_prod;
  logic                       regs_fetch_enable;
  logic [JOB_BEAT_ADDR_W-1:0] regs_all_cq_base;
  logic [JOB_SIZE_W-1:0]      regs_all_cq_size;
  logic [JOB_IDX_W-1:0]       regs_result_cq_head;
  logic [JOB_IDX_W-1:0]       fetch_regs_jq_cons;
  logic [JOB_IDX_W-1:0]       result_regs_cq_tail;
  logic [JST_NUM-1:0]         result_regs_sticky_set;
  logic                       all_regs_busy;

  // Slots
  logic                       slots_fetch_free_valid;
  logic [JOB_SLOT_W-1:0]      slots_fetch_free_slot;
  logic [JOB_GEN_W-1:0]       slots_fetch_free_gen;
  logic                       fetch_slots_alloc;
  job_slot_t                  fetch_slots_entry;
  logic                       feed_slots_err_valid;
  logic [JOB_SLOT_W-1:0]      feed_slots_err_slot;
  logic [JOB_SLOT_W-1:0]      result_slots_slot;
  logic [JOB_GEN_W-1:0]       result_slots_gen;
  logic                       slots_result_valid;
  job_slot_t                  slots_result_entry;
  logic                       slots_result_err;
  logic                       result_slots_claim;
  logic                       result_slots_free;

  // Release order
  logic                       order_fetch_ready;
  logic [JOB_FID_W-1:0]       order_slots_fid;
  pkt_release_t               pkt_order_release;
  logic                       result_order_first;
  logic                       order_result_hold;
  logic [JOB_SLOT_W-1:0]      order_slots_slot;
  logic [JOB_FID_W-1:0]       order_slots_head;
  logic [JOB_FID_W-1:0]       order_slots_rel_end;
  logic                       slots_order_match;
  logic                       slots_order_err;
  logic [JOB_IDX_W-1:0]       slots_order_index;
  logic                       order_slots_end;
  logic                       order_result_cpl_valid;
  logic                       result_order_cpl_ready;
  job_cpl_t                   order_result_cpl;
  logic                       order_all_busy;

  // Fetcher, feeder and result writer
  logic                       fetch_feed_valid;
  logic                       feed_fetch_ready;
  job_frame_t                 fetch_feed_frame;
  logic                       feed_fetch_beat_pop;
  logic                       fetch_result_skip_valid;
  logic                       result_fetch_skip_ready;
  job_cpl_t                   fetch_result_skip;
  logic                       fetch_all_busy;
  logic                       feed_all_busy;
  logic                       slots_all_busy;
  logic                       result_all_busy;

  // Streams through the port
  logic [STREAM_DATA_W-1:0]   feed_pkt_tdata;
  logic [STREAM_KEEP_W-1:0]   feed_pkt_tkeep;
  logic                       feed_pkt_tlast;
  logic [STREAM_USER_W-1:0]   feed_pkt_tuser;
  logic                       feed_pkt_tvalid;
  logic                       pkt_feed_tready;
  logic [STREAM_DATA_W-1:0]   pkt_result_tdata;
  logic [STREAM_KEEP_W-1:0]   pkt_result_tkeep;
  logic                       pkt_result_tlast;
  logic [STREAM_USER_W-1:0]   pkt_result_tuser;
  logic                       pkt_result_tvalid;
  logic                       result_pkt_tready;
  logic                       job_unused;

  // Unit side of the memory master
  logic                       unit_guard_arvalid;
  logic                       guard_unit_arready;
  logic [MEM_ID_W-1:0]        unit_guard_arid;
  logic [MEM_ADDR_W-1:0]      unit_guard_araddr;
  logic [7:0]                 unit_guard_arlen;
  logic                       unit_guard_awvalid;
  logic                       guard_unit_awready;
  logic [MEM_ID_W-1:0]        unit_guard_awid;
  logic [MEM_ADDR_W-1:0]      unit_guard_awaddr;
  logic [7:0]                 unit_guard_awlen;
  logic [MEM_DATA_W-1:0]      unit_guard_wdata;
  logic [MEM_DATA_W/8-1:0]    unit_guard_wstrb;
  logic                       unit_guard_wlast;
  logic                       unit_guard_wvalid;
  logic                       guard_unit_wready;
  logic                       guard_unit_rvalid;
  logic                       guard_unit_bvalid;
  logic                       drain_live;
  logic                       drain_flush;
  logic                       drain_active;
  logic                       drain_open;
  logic                       drain_ar_load;
  logic                       drain_aw_load;
  logic                       drain_w_load;
  logic                       drain_ar_drop;
  logic                       drain_aw_drop;

  bmt_job_regs u_regs (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .core_rst_n            (core_rst_n),
    .host_job_reg_wr_valid (host_job_reg_wr_valid),
    .host_job_reg_wr_index (host_job_reg_wr_index),
    .host_job_reg_wr_data  (host_job_reg_wr_data),
    .host_job_reg_wr_strb  (host_job_reg_wr_strb),
    .host_job_reg_rd_index (host_job_reg_rd_index),
    .job_host_reg_rd_data  (job_host_reg_rd_data),
    .regs_all_jq_base      (regs_all_jq_base),
    .regs_all_jq_size      (regs_all_jq_size),
    .regs_fetch_jq_prod    (regs_fetch_jq_prod),
    .regs_fetch_enable     (regs_fetch_enable),
    .regs_all_cq_base      (regs_all_cq_base),
    .regs_all_cq_size      (regs_all_cq_size),
    .regs_result_cq_head   (regs_result_cq_head),
    .fetch_regs_jq_cons    (fetch_regs_jq_cons),
    .result_regs_cq_tail   (result_regs_cq_tail),
    .all_regs_busy         (all_regs_busy),
    .all_regs_sticky_set   (result_regs_sticky_set),
    .job_host_err          (job_host_err)
  );

  assign all_regs_busy = fetch_all_busy || feed_all_busy || slots_all_busy || result_all_busy
                         || order_all_busy;

  bmt_job_fetch u_fetch (
    .clk                     (clk),
    .core_rst_n              (core_rst_n),
    .regs_all_jq_base        (regs_all_jq_base),
    .regs_all_jq_size        (regs_all_jq_size),
    .regs_fetch_jq_prod      (regs_fetch_jq_prod),
    .regs_fetch_enable       (regs_fetch_enable),
    .fetch_regs_jq_cons      (fetch_regs_jq_cons),
    .job_mem_arvalid         (unit_guard_arvalid),
    .mem_job_arready         (guard_unit_arready),
    .job_mem_arid            (unit_guard_arid),
    .job_mem_araddr          (unit_guard_araddr),
    .job_mem_arlen           (unit_guard_arlen),
    .mem_job_rvalid          (guard_unit_rvalid),
    .mem_job_rid             (mem_job_rid),
    .mem_job_rdata           (mem_job_rdata),
    .mem_job_rresp           (mem_job_rresp),
    .slots_fetch_free_valid  (slots_fetch_free_valid),
    .slots_fetch_free_slot   (slots_fetch_free_slot),
    .slots_fetch_free_gen    (slots_fetch_free_gen),
    .order_fetch_ready       (order_fetch_ready),
    .fetch_slots_alloc       (fetch_slots_alloc),
    .fetch_slots_entry       (fetch_slots_entry),
    .fetch_feed_valid        (fetch_feed_valid),
    .feed_fetch_ready        (feed_fetch_ready),
    .fetch_feed_frame        (fetch_feed_frame),
    .feed_fetch_beat_pop     (feed_fetch_beat_pop),
    .fetch_result_skip_valid (fetch_result_skip_valid),
    .result_fetch_skip_ready (result_fetch_skip_ready),
    .fetch_result_skip       (fetch_result_skip),
    .fetch_all_busy          (fetch_all_busy)
  );

  bmt_job_slots u_slots (
    .clk                    (clk),
    .core_rst_n             (core_rst_n),
    .slots_fetch_free_valid (slots_fetch_free_valid),
    .slots_fetch_free_slot  (slots_fetch_free_slot),
    .slots_fetch_free_gen   (slots_fetch_free_gen),
    .fetch_slots_alloc      (fetch_slots_alloc),
    .fetch_slots_entry      (fetch_slots_entry),
    .order_slots_fid        (order_slots_fid),
    .feed_slots_err_valid   (feed_slots_err_valid),
    .feed_slots_err_slot    (feed_slots_err_slot),
    .result_slots_slot      (result_slots_slot),
    .result_slots_gen       (result_slots_gen),
    .slots_result_valid     (slots_result_valid),
    .slots_result_entry     (slots_result_entry),
    .slots_result_err       (slots_result_err),
    .result_slots_claim     (result_slots_claim),
    .result_slots_free      (result_slots_free),
    .order_slots_slot       (order_slots_slot),
    .order_slots_head       (order_slots_head),
    .order_slots_rel_end    (order_slots_rel_end),
    .slots_order_match      (slots_order_match),
    .slots_order_err        (slots_order_err),
    .slots_order_index      (slots_order_index),
    .order_slots_end        (order_slots_end),
    .slots_all_busy         (slots_all_busy)
  );

  bmt_job_order u_order (
    .clk                    (clk),
    .core_rst_n             (core_rst_n),
    .order_fetch_ready      (order_fetch_ready),
    .fetch_order_push       (fetch_slots_alloc),
    .fetch_order_slot       (slots_fetch_free_slot),
    .order_slots_fid        (order_slots_fid),
    .pkt_order_release      (pkt_order_release),
    .result_order_first     (result_order_first),
    .order_result_hold      (order_result_hold),
    .order_slots_slot       (order_slots_slot),
    .order_slots_head       (order_slots_head),
    .order_slots_rel_end    (order_slots_rel_end),
    .slots_order_match      (slots_order_match),
    .slots_order_err        (slots_order_err),
    .slots_order_index      (slots_order_index),
    .order_slots_end        (order_slots_end),
    .order_result_cpl_valid (order_result_cpl_valid),
    .result_order_cpl_ready (result_order_cpl_ready),
    .order_result_cpl       (order_result_cpl),
    .order_all_busy         (order_all_busy)
  );

  bmt_job_feed u_feed (
    .clk                  (clk),
    .core_rst_n           (core_rst_n),
    .fetch_feed_valid     (fetch_feed_valid),
    .feed_fetch_ready     (feed_fetch_ready),
    .fetch_feed_frame     (fetch_feed_frame),
    .feed_fetch_beat_pop  (feed_fetch_beat_pop),
    .mem_job_rvalid       (guard_unit_rvalid),
    .mem_job_rid          (mem_job_rid),
    .mem_job_rdata        (mem_job_rdata),
    .mem_job_rresp        (mem_job_rresp),
    .feed_slots_err_valid (feed_slots_err_valid),
    .feed_slots_err_slot  (feed_slots_err_slot),
    .feed_pkt_tdata       (feed_pkt_tdata),
    .feed_pkt_tkeep       (feed_pkt_tkeep),
    .feed_pkt_tlast       (feed_pkt_tlast),
    .feed_pkt_tuser       (feed_pkt_tuser),
    .feed_pkt_tvalid      (feed_pkt_tvalid),
    .pkt_feed_tready      (pkt_feed_tready),
    .feed_all_busy        (feed_all_busy)
  );

  // The stream peers of the port are reset with the core, so its trackers are too
  bmt_pkt_port #(
    .DMEM_BYTES (DMEM_BYTES),
    .RING_BYTES (DMEM_BYTES / 2),
    .FCS_CHECK  (1'b0)
  ) u_port (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .core_rst_n        (core_rst_n),
    .rx_tdata          (feed_pkt_tdata),
    .rx_tkeep          (feed_pkt_tkeep),
    .rx_tlast          (feed_pkt_tlast),
    .rx_tuser          (feed_pkt_tuser),
    .rx_tvalid         (feed_pkt_tvalid),
    .rx_tready         (pkt_feed_tready),
    .tx_tdata          (pkt_result_tdata),
    .tx_tkeep          (pkt_result_tkeep),
    .tx_tlast          (pkt_result_tlast),
    .tx_tuser          (pkt_result_tuser),
    .tx_tvalid         (pkt_result_tvalid),
    .tx_tready         (result_pkt_tready),
    .lsu_pkt_cmd_valid (lsu_pkt_cmd_valid),
    .pkt_lsu_cmd_ready (pkt_lsu_cmd_ready),
    .lsu_pkt_cmd       (lsu_pkt_cmd),
    .pkt_lsu_rsp       (pkt_lsu_rsp),
    .core_pkt_order    (core_pkt_order),
    .pkt_ldm_ing_valid (job_ldm_ing_valid),
    .pkt_ldm_ing_addr  (job_ldm_ing_addr),
    .pkt_ldm_ing_strb  (job_ldm_ing_strb),
    .pkt_ldm_ing_data  (job_ldm_ing_data),
    .pkt_ldm_egr_valid (job_ldm_egr_valid),
    .ldm_pkt_egr_ready (ldm_job_egr_ready),
    .pkt_ldm_egr_req   (job_ldm_egr_req),
    .ldm_pkt_egr_rsp   (ldm_job_egr_rsp),
    .pkt_core_ring     (job_core_ring),
    .pkt_core_busy     (job_core_busy),
    .pkt_core_age_valid(job_core_age_valid),
    .pkt_core_age_seq  (job_core_age_seq),
    .pkt_job_release   (pkt_order_release)
  );

  bmt_job_result u_result (
    .clk                     (clk),
    .core_rst_n              (core_rst_n),
    .pkt_result_tdata        (pkt_result_tdata),
    .pkt_result_tkeep        (pkt_result_tkeep),
    .pkt_result_tlast        (pkt_result_tlast),
    .pkt_result_tuser        (pkt_result_tuser),
    .pkt_result_tvalid       (pkt_result_tvalid),
    .result_pkt_tready       (result_pkt_tready),
    .result_slots_slot       (result_slots_slot),
    .result_slots_gen        (result_slots_gen),
    .slots_result_valid      (slots_result_valid),
    .slots_result_entry      (slots_result_entry),
    .slots_result_err        (slots_result_err),
    .result_slots_claim      (result_slots_claim),
    .result_slots_free       (result_slots_free),
    .result_order_first      (result_order_first),
    .order_result_hold       (order_result_hold),
    .order_result_cpl_valid  (order_result_cpl_valid),
    .result_order_cpl_ready  (result_order_cpl_ready),
    .order_result_cpl        (order_result_cpl),
    .fetch_result_skip_valid (fetch_result_skip_valid),
    .result_fetch_skip_ready (result_fetch_skip_ready),
    .fetch_result_skip       (fetch_result_skip),
    .regs_all_cq_base        (regs_all_cq_base),
    .regs_all_cq_size        (regs_all_cq_size),
    .regs_result_cq_head     (regs_result_cq_head),
    .result_regs_cq_tail     (result_regs_cq_tail),
    .result_host_done        (job_host_done),
    .result_regs_sticky_set  (result_regs_sticky_set),
    .job_mem_awvalid         (unit_guard_awvalid),
    .mem_job_awready         (guard_unit_awready),
    .job_mem_awid            (unit_guard_awid),
    .job_mem_awaddr          (unit_guard_awaddr),
    .job_mem_awlen           (unit_guard_awlen),
    .job_mem_wdata           (unit_guard_wdata),
    .job_mem_wstrb           (unit_guard_wstrb),
    .job_mem_wlast           (unit_guard_wlast),
    .job_mem_wvalid          (unit_guard_wvalid),
    .mem_job_wready          (guard_unit_wready),
    .mem_job_bvalid          (guard_unit_bvalid),
    .mem_job_bid             (mem_job_bid),
    .mem_job_bresp           (mem_job_bresp),
    .result_all_busy         (result_all_busy)
  );

  // Drain and answer requests through a core reset as every master of the memory does, and
  // drop the requests held here, which the arbiter has not taken. Write data passes straight
  // through, as the result writer sends it from its buffers. Every write address here also
  // holds an entry of the result writer's write order FIFO until its data is sent, so a length
  // FIFO of that depth never refuses an address.
  bmt_axi_drain #(
    .WLEN_DEPTH (JOB_WORDER_DEPTH),
    .OUT_W      (7),
    .W_FLOP     (1'b0),
    .DROP_HELD  (1'b1)
  ) u_drain (
    .clk               (clk),
    .rst_n             (rst_n),
    .core_live         (core_rst_n),
    .core_axi_ar_valid (unit_guard_arvalid),
    .axi_core_ar_ready (guard_unit_arready),
    .core_axi_ar_id    (unit_guard_arid),
    .core_axi_ar_addr  (unit_guard_araddr),
    .core_axi_ar_len   (unit_guard_arlen),
    .core_axi_aw_valid (unit_guard_awvalid),
    .axi_core_aw_ready (guard_unit_awready),
    .core_axi_aw_id    (unit_guard_awid),
    .core_axi_aw_addr  (unit_guard_awaddr),
    .core_axi_aw_len   (unit_guard_awlen),
    .core_axi_w_valid  (unit_guard_wvalid),
    .axi_core_w_ready  (guard_unit_wready),
    .core_axi_w_data   (unit_guard_wdata),
    .core_axi_w_strb   (unit_guard_wstrb),
    .mem_axi_r_done    (mem_job_rvalid && mem_job_rlast),
    .mem_axi_b_done    (mem_job_bvalid),
    .mem_arvalid       (job_mem_arvalid),
    .mem_arready       (mem_job_arready),
    .mem_arid          (job_mem_arid),
    .mem_araddr        (job_mem_araddr),
    .mem_arlen         (job_mem_arlen),
    .mem_awvalid       (job_mem_awvalid),
    .mem_awready       (mem_job_awready),
    .mem_awid          (job_mem_awid),
    .mem_awaddr        (job_mem_awaddr),
    .mem_awlen         (job_mem_awlen),
    .mem_wvalid        (job_mem_wvalid),
    .mem_wready        (mem_job_wready),
    .mem_wdata         (job_mem_wdata),
    .mem_wstrb         (job_mem_wstrb),
    .mem_wlast         (job_mem_wlast),
    .axi_all_live      (drain_live),
    .axi_all_drain_q   (drain_flush),
    .axi_all_drain     (drain_active),
    .axi_all_open      (drain_open),
    .axi_all_ar_load   (drain_ar_load),
    .axi_all_aw_load   (drain_aw_load),
    .axi_all_w_load    (drain_w_load),
    .axi_all_ar_drop   (drain_ar_drop),
    .axi_all_aw_drop   (drain_aw_drop)
  );

  // Take every response, and drop those that answer requests from before a core reset.
  // The arbiter keeps the memory's ready low in reset.
  assign job_mem_rready = 1'b1;
  assign job_mem_bready = 1'b1;
  assign guard_unit_rvalid = mem_job_rvalid && drain_open;
  assign guard_unit_bvalid = mem_job_bvalid && drain_open;

  assign job_unused = ^{unit_guard_wlast, drain_live, drain_flush, drain_active, drain_ar_load,
                        drain_aw_load, drain_w_load, drain_ar_drop, drain_aw_drop};

endmodule

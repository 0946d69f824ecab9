// Job DMA invariants

module bmt_job_chk
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
  import bmt_job_pkg::*;
#(
  parameter int unsigned WORDER_CNT_W = $clog2(JOB_WORDER_DEPTH) + 1,
  parameter int unsigned REL_CNT_W    = $clog2(JOB_REL_DEPTH) + 1
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       core_rst_n,
  input logic                       drain,
  input logic                       unit_ar_take,
  input logic                       unit_aw_take,
  input logic                       unit_aw_valid,
  input logic                       wlen_ready,
  input logic [WORDER_CNT_W-1:0]    wlen_count,
  input logic [WORDER_CNT_W-1:0]    worder_count,

  // Memory master side
  input logic                       job_mem_arvalid,
  input logic                       mem_job_arready,
  input logic [MEM_ID_W-1:0]        job_mem_arid,
  input logic [MEM_ADDR_W-1:0]      job_mem_araddr,
  input logic [7:0]                 job_mem_arlen,
  input logic                       job_mem_rready,
  input logic                       mem_job_rvalid,
  input logic [MEM_ID_W-1:0]        mem_job_rid,
  input logic                       job_mem_awvalid,
  input logic                       mem_job_awready,
  input logic [MEM_ID_W-1:0]        job_mem_awid,
  input logic [MEM_ADDR_W-1:0]      job_mem_awaddr,
  input logic [7:0]                 job_mem_awlen,
  input logic [MEM_DATA_W-1:0]      job_mem_wdata,
  input logic [MEM_DATA_W/8-1:0]    job_mem_wstrb,
  input logic                       job_mem_wlast,
  input logic                       job_mem_wvalid,
  input logic                       mem_job_wready,
  input logic                       job_mem_bready,
  input logic                       mem_job_bvalid,
  input logic [MEM_ID_W-1:0]        mem_job_bid,

  // Ingress stream into the port
  input logic [STREAM_KEEP_W-1:0]   feed_pkt_tkeep,
  input logic                       feed_pkt_tlast,
  input logic [STREAM_USER_W-1:0]   feed_pkt_tuser,
  input logic                       feed_pkt_tvalid,
  input logic                       pkt_feed_tready,

  // Buffers
  input logic                       desc_push,
  input logic                       desc_in_ready,
  input logic                       beat_push,
  input logic                       beat_in_ready,
  input logic                       cpl_push,
  input logic                       cpl_ready,
  input logic                       bq_valid,
  input logic [JOB_DESC_CNT_W-1:0]  desc_reserved,
  input logic [JOB_PKT_CNT_W-1:0]   pkt_reserved,
  input logic [JOB_CPL_CNT_W-1:0]   cpl_reserved,

  // Slots
  input logic                       slot_alloc,
  input logic [JOB_SLOT_W-1:0]      slot_alloc_slot,
  input logic                       slot_free,
  input logic [JOB_SLOT_W-1:0]      slot_free_slot,
  input logic [JOB_SLOTS-1:0]       slot_valid,
  input logic [JOB_SLOTS-1:0]       slot_claimed,
  input logic [JOB_SLOTS-1:0][JOB_FID_W-1:0] slot_fid,
  input logic                       slot_end,
  input logic [JOB_SLOT_W-1:0]      slot_end_slot,

  // Release order
  input logic                       order_push,
  input logic                       order_ready,
  input logic [JOB_FID_W-1:0]       order_head,
  input logic [JOB_FID_W-1:0]       order_tail,
  input pkt_release_t               port_release,
  input logic                       rel_push,
  input logic [REL_CNT_W-1:0]       rel_count,
  input logic                       rel_apply,
  input logic [JOB_FID_W-1:0]       rel_head_frames,
  input logic [JOB_FID_W-1:0]       rel_head_fid,
  input logic [JOB_FID_W-1:0]       rel_end,
  input logic [JOB_FID_W-1:0]       passed,
  input logic                       result_first,
  input logic                       result_match,
  input logic                       stray_set,

  // Ring indices
  input logic [JOB_IDX_W-1:0]       jq_prod,
  input logic [JOB_IDX_W-1:0]       jq_cons,
  input logic [JOB_IDX_W-1:0]       jq_fetch,
  input logic [JOB_SIZE_W-1:0]      jq_size,
  input logic [JOB_IDX_W-1:0]       cq_head,
  input logic [JOB_IDX_W-1:0]       cq_issue,
  input logic [JOB_IDX_W-1:0]       cq_tail,
  input logic [JOB_SIZE_W-1:0]      cq_size
);

  logic [16:0]          jq_entries;
  logic [16:0]          cq_entries;
  logic [JOB_FID_W-1:0] taken_end_q;

  assign jq_entries = 17'd1 << jq_size;
  assign cq_entries = 17'd1 << cq_size;

  // Requests are held until taken
  a_ar_hold:
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_arvalid && !mem_job_arready |=> job_mem_arvalid
      && $stable(
      job_mem_arid
  ) && $stable(
      job_mem_araddr
  ) && $stable(
      job_mem_arlen
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_awvalid && !mem_job_awready |=> job_mem_awvalid
      && $stable(
      job_mem_awid
  ) && $stable(
      job_mem_awaddr
  ) && $stable(
      job_mem_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_wvalid && !mem_job_wready |=> job_mem_wvalid
      && $stable(
      job_mem_wdata
  ) && $stable(
      job_mem_wstrb
  ) && $stable(
      job_mem_wlast
  ));

  // Bursts are aligned, at most 16 beats and inside one 1 KB block
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_arvalid |-> (job_mem_araddr[5:0] == '0) && (job_mem_arlen < 8'd16)
      && ({1'b0, job_mem_araddr[9:6]} + job_mem_arlen[4:0] < 5'd16));
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_awvalid |-> (job_mem_awaddr[5:0] == '0) && (job_mem_awlen < 8'd16)
      && ({1'b0, job_mem_awaddr[9:6]} + job_mem_awlen[4:0] < 5'd16));
  a_ar_id :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_arvalid |-> (job_mem_arid == JOB_ID_DESC) || (job_mem_arid == JOB_ID_PKT));
  a_aw_id :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_awvalid |-> (job_mem_awid == JOB_ID_RESULT) || (job_mem_awid == JOB_ID_CPL));
  a_cpl_single :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_awvalid && (job_mem_awid == JOB_ID_CPL) |-> job_mem_awlen == '0);

  // Responses are never held back
  a_rready :
  assert property (@(posedge clk) disable iff (!core_rst_n) job_mem_rready);
  a_bready :
  assert property (@(posedge clk) disable iff (!core_rst_n) job_mem_bready);
  a_r_id :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    mem_job_rvalid |-> (mem_job_rid == JOB_ID_DESC) || (mem_job_rid == JOB_ID_PKT));
  a_b_id :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    mem_job_bvalid |-> (mem_job_bid == JOB_ID_RESULT) || (mem_job_bid == JOB_ID_CPL));
  a_b_known :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    mem_job_bvalid && !drain && (mem_job_bid == JOB_ID_RESULT) |-> bq_valid);

  // From a core reset until every earlier request is answered, nothing new is issued
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> !unit_ar_take && !unit_aw_take);

  // The arbiter has not taken what is held here, so a core reset drops it
  a_reset_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    !core_rst_n |-> !job_mem_arvalid && !job_mem_awvalid);

  // Each write address past the drain keeps its write order entry until its data is sent, so
  // the length FIFO holds no more than the write order FIFO and never refuses an address
  a_wlen_order :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    !drain |-> (wlen_count + WORDER_CNT_W'(unit_aw_valid)) == worder_count);
  a_wlen_room :
  assert property (@(posedge clk) disable iff (!core_rst_n) !drain && unit_aw_valid |-> wlen_ready);

  // Ingress beats are held, full before tlast, and carry no error flag mid-frame
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    feed_pkt_tvalid && !pkt_feed_tready |=> feed_pkt_tvalid && $stable(
      feed_pkt_tkeep
  ) && $stable(
      feed_pkt_tlast
  ) && $stable(
      feed_pkt_tuser
  ));
  a_rx_keep :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    feed_pkt_tvalid && !feed_pkt_tlast |-> &feed_pkt_tkeep);
  a_rx_keep_first :
  assert property (@(posedge clk) disable iff (!core_rst_n) feed_pkt_tvalid |-> feed_pkt_tkeep[0]);

  // Buffers never overflow, because room is reserved ahead
  a_desc_room :
  assert property (@(posedge clk) disable iff (!core_rst_n) desc_push |-> desc_in_ready);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!core_rst_n) beat_push |-> beat_in_ready);
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!core_rst_n) cpl_push |-> cpl_ready);
  a_desc_level :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    desc_reserved <= JOB_DESC_CNT_W'(JOB_DESC_ROOM));
  a_pkt_level :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    pkt_reserved <= JOB_PKT_CNT_W'(JOB_PKT_ROOM));
  a_cpl_level :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    cpl_reserved <= JOB_CPL_CNT_W'(JOB_CPL_DEPTH));

  // Slots are taken only when free and freed only when taken
  a_slot_alloc :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    slot_alloc |-> !slot_valid[slot_alloc_slot]);
  a_slot_free :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    slot_free |-> slot_valid[slot_free_slot]);

  // Every job ends exactly once, by its result or by the release of its frame
  a_end_valid :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    slot_end |-> slot_valid[slot_end_slot] && !slot_claimed[slot_end_slot]);
  a_end_once :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    slot_end && slot_free |-> slot_end_slot != slot_free_slot);
  a_free_claimed :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    slot_free |-> slot_claimed[slot_free_slot] || result_first);

  // A job without a result keeps its frame in the release queue, so no job is lost
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    a_job_queued :
    assert property (@(posedge clk) disable iff (!core_rst_n)
      slot_valid[s] && !slot_claimed[s] |-> (slot_fid[s] - order_head) < (order_tail - order_head));
  end

  // Release queues stay within their depths and ahead of the frames passed
  a_order_room :
  assert property (@(posedge clk) disable iff (!core_rst_n) order_push |-> order_ready);
  a_order_depth :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (order_tail - order_head) <= JOB_FID_W'(JOB_ORDER_DEPTH));
  a_rel_room :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    rel_push |-> rel_count < REL_CNT_W'(JOB_REL_DEPTH));
  a_rel_named :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    rel_apply |-> (rel_head_fid - order_head) < (order_tail - order_head));
  a_rel_forward :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    rel_apply |-> (rel_head_fid - rel_end) < (order_tail - rel_end));
  a_rel_ahead :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (rel_count != '0) |-> !((rel_head_frames - passed) >= JOB_FID_W'(JOB_ORDER_DEPTH)));
  a_port_ahead :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    port_release.pending |-> !((port_release.pending_frames - passed) >= JOB_FID_W'(JOB_ORDER_DEPTH)));
  a_take_pending :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    port_release.take |-> port_release.pending);

  // Releases that take name rising frames, each of a job still in the frame-order queue, so
  // the release queue holds at most one entry per queued job
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      taken_end_q <= '0;
    end else if (port_release.take) begin
      taken_end_q <= port_release.fid + 1'b1;
    end
  end

  a_take_frame :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    port_release.take |-> (port_release.fid - taken_end_q) < (order_tail - taken_end_q));
  a_rel_jobs :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    JOB_FID_W'(rel_count) <= (order_tail - rel_end));

  // A first beat that names no job without a result is dropped and counted as stray
  a_stray :
  assert property (@(posedge clk) disable iff (!core_rst_n) result_first |=> stray_set == !$past(
      result_match
  ));
  a_stray_only :
  assert property (@(posedge clk) disable iff (!core_rst_n) !result_first |=> !stray_set);

  // Indices move forward by one at most and stay within their rings
  a_cons_step :
  assert property (@(posedge clk) disable iff (!core_rst_n) ##1 (jq_cons == $past(
      jq_cons
  )) || (jq_cons == $past(
      jq_cons
  ) + 1'b1));
  a_cons_behind :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (jq_fetch - jq_cons) <= JOB_IDX_W'(JOB_DESC_ROOM));
  a_tail_step :
  assert property (@(posedge clk) disable iff (!core_rst_n) ##1 (cq_tail == $past(
      cq_tail
  )) || (cq_tail == $past(
      cq_tail
  ) + 1'b1));
  a_tail_behind :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (cq_issue - cq_tail) <= JOB_IDX_W'(JOB_CPL_WRITES));
  a_cq_room :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    job_mem_awvalid && mem_job_awready && (job_mem_awid == JOB_ID_CPL)
      |-> {1'b0, cq_issue - cq_head} <= cq_entries);
  a_jq_room :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    desc_push |-> {1'b0, jq_fetch - jq_cons} <= jq_entries);

  // Unknown values on a valid handshake
  a_ar_known :
  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(
      job_mem_arvalid
  ) && !$isunknown(
      job_mem_awvalid
  ) && !$isunknown(
      job_mem_wvalid
  ) && !$isunknown(
      feed_pkt_tvalid
  ));
  a_prod_known :
  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(jq_prod));

endmodule

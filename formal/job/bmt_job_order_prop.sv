// Job release queue never overflows

module bmt_job_order_prop
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
  import bmt_job_pkg::*;
#(
  parameter int unsigned ORDER_DEPTH = JOB_ORDER_DEPTH,
  parameter int unsigned REL_DEPTH   = JOB_REL_DEPTH
) (
  input logic                  clk,
  input logic                  core_rst_n,
  input logic                  fetch_order_push,
  input logic [JOB_SLOT_W-1:0] fetch_order_slot,
  input pkt_release_t          pkt_order_release,
  input logic                  result_order_first,
  input logic                  slots_order_match,
  input logic                  slots_order_err,
  input logic [ JOB_IDX_W-1:0] slots_order_index,
  input logic                  result_order_cpl_ready
);

  localparam int unsigned REL_IDX_W = $clog2(REL_DEPTH);
  localparam int unsigned REL_CNT_W = REL_IDX_W + 1;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH) + 1;

  logic                  order_ready;
  logic [ JOB_FID_W-1:0] order_fid;
  logic                  result_hold;
  logic [JOB_SLOT_W-1:0] order_slot;
  logic [ JOB_FID_W-1:0] order_head;
  logic [ JOB_FID_W-1:0] order_rel_end;
  logic                  order_end;
  logic                  cpl_valid;
  job_cpl_t              cpl;
  logic                  all_busy;

  logic [ JOB_FID_W-1:0] launched_q;
  logic [ JOB_FID_W-1:0] taken_end_q;
  logic [ JOB_FID_W-1:0] rel_end;
  logic [ JOB_FID_W-1:0] rel_span;
  logic [ REL_CNT_W-1:0] rel_count;
  logic                  initialized_q;

  initial initialized_q = 1'b0;

  bmt_job_order #(
    .ORDER_DEPTH (ORDER_DEPTH),
    .REL_DEPTH   (REL_DEPTH)
  ) u_order (
    .clk                    (clk),
    .core_rst_n             (core_rst_n),
    .order_fetch_ready      (order_ready),
    .fetch_order_push       (fetch_order_push),
    .fetch_order_slot       (fetch_order_slot),
    .order_slots_fid        (order_fid),
    .pkt_order_release      (pkt_order_release),
    .result_order_first     (result_order_first),
    .order_result_hold      (result_hold),
    .order_slots_slot       (order_slot),
    .order_slots_head       (order_head),
    .order_slots_rel_end    (order_rel_end),
    .slots_order_match      (slots_order_match),
    .slots_order_err        (slots_order_err),
    .slots_order_index      (slots_order_index),
    .order_slots_end        (order_end),
    .order_result_cpl_valid (cpl_valid),
    .result_order_cpl_ready (result_order_cpl_ready),
    .order_result_cpl       (cpl),
    .order_all_busy         (all_busy)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  // Count launched jobs and the frames released so far by the port
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      launched_q <= '0;
      taken_end_q <= '0;
    end else begin
      if (fetch_order_push) begin
        launched_q <= launched_q + 1'b1;
      end
      if (pkt_order_release.take) begin
        taken_end_q <= pkt_order_release.fid + 1'b1;
      end
    end
  end

  // Launch only with room, and take releases as the port does: each names a frame after the
  // last one released and of a job already launched, while the release is still pending
  always_comb begin
    if (!initialized_q) begin
      assume (!core_rst_n);
    end
    if (fetch_order_push) begin
      assume (order_ready);
    end
    if (pkt_order_release.take) begin
      assume (pkt_order_release.pending);
      assume ((pkt_order_release.fid - taken_end_q) < (launched_q - taken_end_q));
    end
  end

  assign rel_end = u_order.rel_end_q;
  assign rel_count = u_order.rel_count_q;
  assign rel_span = taken_end_q - rel_end;

  // No overflow, and at most one entry per launched job not yet reached by a release
  always_comb begin
    if (initialized_q && core_rst_n) begin
      if (u_order.rel_push) begin
        assert (rel_count < REL_CNT_W'(REL_DEPTH));
      end
      assert (JOB_FID_W'(rel_count) <= (launched_q - rel_end));
    end
  end

  // Strengthen the induction: the queue ends follow the launches, the released frames lie
  // between the applied end and the launches, and entry k leaves at least count - k frames
  // up to the last release taken
  always_comb begin
    if (initialized_q && core_rst_n) begin
      assert (u_order.order_tail_q == launched_q);
      assert (ORDER_CNT_W'(launched_q - u_order.order_head_q) == u_order.u_order_fifo.count);
      assert ((launched_q - u_order.order_head_q) <= JOB_FID_W'(ORDER_DEPTH));
      assert ((rel_end - u_order.order_head_q) <= (launched_q - u_order.order_head_q));
      assert (rel_span <= (launched_q - rel_end));
      assert (JOB_FID_W'(rel_count) <= rel_span);
      assert (rel_count <= REL_CNT_W'(REL_DEPTH));
      assert (REL_IDX_W'(u_order.rel_tail_q - u_order.rel_head_q) == REL_IDX_W'(rel_count));
    end
  end

  for (genvar e = 0; e < REL_DEPTH; e++) begin : g_entry
    logic [REL_IDX_W-1:0] place;
    logic                     live;

    // Place of entry e behind the head, and whether it is queued
    assign place = REL_IDX_W'(e) - u_order.rel_head_q;
    assign live = (rel_count == REL_CNT_W'(REL_DEPTH)) || (REL_CNT_W'(place) < rel_count);

    always_comb begin
      if (initialized_q && core_rst_n && live) begin
        assert ((u_order.rel_fid_q[e] - rel_end) < rel_span);
        assert ((taken_end_q - u_order.rel_fid_q[e]) >= JOB_FID_W'(rel_count - REL_CNT_W'(place)));
        if (place != '0) begin
          assert ((taken_end_q - u_order.rel_fid_q[e])
                  < (taken_end_q - u_order.rel_fid_q[(e+REL_DEPTH-1)%REL_DEPTH]));
        end
      end
    end
  end

endmodule

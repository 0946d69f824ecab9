// Job ends at ring releases

module bmt_job_order
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
  import bmt_job_pkg::*;
#(
  parameter int unsigned ORDER_DEPTH = JOB_ORDER_DEPTH,
  parameter int unsigned REL_DEPTH   = JOB_REL_DEPTH
) (
  input  logic                  clk,
  input  logic                  core_rst_n,

  // Jobs in frame order as the fetcher launches them
  output logic                  order_fetch_ready,
  input  logic                  fetch_order_push,
  input  logic [JOB_SLOT_W-1:0] fetch_order_slot,
  output logic [JOB_FID_W-1:0]  order_slots_fid,

  // Releases of the port
  input  pkt_release_t          pkt_order_release,

  // First beats of the egress frames at the result input
  input  logic                  result_order_first,
  output logic                  order_result_hold,

  // Job of the oldest frame still queued
  output logic [JOB_SLOT_W-1:0] order_slots_slot,
  output logic [JOB_FID_W-1:0]  order_slots_head,
  output logic [JOB_FID_W-1:0]  order_slots_rel_end,
  input  logic                  slots_order_match,
  input  logic                  slots_order_err,
  input  logic [JOB_IDX_W-1:0]  slots_order_index,
  output logic                  order_slots_end,

  // Completions of jobs that end without a result
  output logic                  order_result_cpl_valid,
  input  logic                  result_order_cpl_ready,
  output job_cpl_t              order_result_cpl,

  output logic                  order_all_busy
);

  localparam int unsigned REL_IDX_W = $clog2(REL_DEPTH);
  localparam int unsigned REL_CNT_W = REL_IDX_W + 1;

  // Frame-order queue of slots, with the frame numbers at its ends
  logic [JOB_FID_W-1:0]                       order_head_q;
  logic [JOB_FID_W-1:0]                       order_tail_q;
  logic                                       order_valid;
  logic [JOB_SLOT_W-1:0]                      order_head_slot;
  logic                                       order_pop;

  // Releases taken by the port and not yet applied
  logic [REL_DEPTH-1:0][JOB_FID_W-1:0]    rel_fid_q;
  logic [REL_DEPTH-1:0][JOB_FID_W-1:0]    rel_frames_q;
  logic [REL_IDX_W-1:0]                   rel_head_q;
  logic [REL_IDX_W-1:0]                   rel_tail_q;
  logic [REL_IDX_W-1:0]                   rel_last;
  logic [REL_CNT_W-1:0]                       rel_count_q;
  logic                                       rel_valid;
  logic [JOB_FID_W-1:0]                       rel_head_fid;
  logic [JOB_FID_W-1:0]                       rel_head_frames;
  logic                                       rel_merge;
  logic                                       rel_push;
  logic                                       rel_pop;

  // Egress frames whose first beat has passed the result input
  logic [JOB_FID_W-1:0]                       passed_q;

  // Frames released up to here; the jobs before it leave the queue one a cycle
  logic [JOB_FID_W-1:0]                       rel_end_q;
  logic                                       apply;
  logic                                       pop_valid;
  logic                                       no_result;
  logic                                       step;

  // Queue launched jobs
  bmt_fifo #(
    .WIDTH (JOB_SLOT_W),
    .DEPTH (ORDER_DEPTH)
  ) u_order_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (fetch_order_push),
    .in_ready  (order_fetch_ready),
    .in_data   (fetch_order_slot),
    .out_valid (order_valid),
    .out_ready (order_pop),
    .out_data  (order_head_slot)
  );

  assign order_slots_fid = order_tail_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      if (fetch_order_push) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  // Count first beats
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      passed_q <= '0;
    end else if (result_order_first) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // Queue each release that takes. Marks only grow, and a release with the mark of the
  // newest entry names a later frame, so it replaces that entry's frame.
  assign rel_valid = rel_count_q != '0;
  assign rel_last = rel_tail_q - 1'b1;
  assign rel_head_fid = rel_fid_q[rel_head_q];
  assign rel_head_frames = rel_frames_q[rel_head_q];
  assign rel_merge = pkt_order_release.take && rel_valid
                     && (rel_frames_q[rel_last] == pkt_order_release.pending_frames)
                     && !(rel_pop && (rel_count_q == REL_CNT_W'(1)));
  assign rel_push = pkt_order_release.take && !rel_merge;

  always_ff @(posedge clk) begin
    if (rel_push) begin
      rel_fid_q[rel_tail_q] <= pkt_order_release.fid;
      rel_frames_q[rel_tail_q] <= pkt_order_release.pending_frames;
    end else if (rel_merge) begin
      rel_fid_q[rel_last] <= pkt_order_release.fid;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rel_head_q <= '0;
      rel_tail_q <= '0;
      rel_count_q <= '0;
    end else begin
      if (rel_push) begin
        rel_tail_q <= rel_tail_q + 1'b1;
      end
      if (rel_pop) begin
        rel_head_q <= rel_head_q + 1'b1;
      end
      rel_count_q <= rel_count_q + REL_CNT_W'(rel_push) - REL_CNT_W'(rel_pop);
    end
  end

  // Hold the next first beat while a release queued ahead of its descriptor waits
  assign order_result_hold = (rel_valid && (rel_head_frames == passed_q))
                             || (pkt_order_release.pending
                                 && (pkt_order_release.pending_frames == passed_q));

  // Apply the oldest release once every frame queued through its descriptor has passed.
  // From then on a result for a job up to its frame is a stray, and the queue pops those jobs
  // one a cycle, ending each that has no result.
  assign apply = rel_valid && (rel_head_frames == passed_q);
  assign rel_pop = apply;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rel_end_q <= '0;
    end else if (apply) begin
      rel_end_q <= rel_head_fid + 1'b1;
    end
  end

  assign order_slots_rel_end = rel_end_q;
  assign order_slots_slot = order_head_slot;
  assign order_slots_head = order_head_q;
  assign pop_valid = (order_head_q != rel_end_q) && order_valid;
  assign no_result = pop_valid && slots_order_match;
  assign step = pop_valid && (!no_result || result_order_cpl_ready);
  assign order_pop = step;
  assign order_slots_end = step && no_result;

  assign order_result_cpl_valid = no_result;
  assign order_result_cpl.meta = '0;
  assign order_result_cpl.index = slots_order_index;
  assign order_result_cpl.length = '0;
  always_comb begin
    order_result_cpl.status = '0;
    order_result_cpl.status[CPL_READ_ERROR] = slots_order_err;
    order_result_cpl.status[CPL_NO_RESULT] = 1'b1;
  end

  assign order_all_busy = rel_valid || pop_valid;

endmodule

// Job slots keep one owner each

module bmt_job_slots_prop
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input logic                  clk,
  input logic                  core_rst_n,
  input logic                  fetch_slots_alloc,
  input job_slot_t             fetch_slots_entry,
  input logic                  feed_slots_err_valid,
  input logic [JOB_SLOT_W-1:0] feed_slots_err_slot,
  input logic [JOB_SLOT_W-1:0] result_slots_slot,
  input logic [ JOB_GEN_W-1:0] result_slots_gen,
  input logic                  result_slots_claim,
  input logic                  result_slots_free,
  input logic [ JOB_FID_W-1:0] order_slots_fid,
  input logic [JOB_SLOT_W-1:0] order_slots_slot,
  input logic [ JOB_FID_W-1:0] order_slots_head,
  input logic [ JOB_FID_W-1:0] order_slots_rel_end,
  input logic                  order_slots_end
);

  logic                  free_valid;
  logic [JOB_SLOT_W-1:0] free_slot;
  logic [ JOB_GEN_W-1:0] free_gen;
  logic                  order_match;
  logic                  order_err;
  logic [ JOB_IDX_W-1:0] order_index;
  logic                  result_valid;
  job_slot_t             result_entry;
  logic                  result_err;
  logic                  all_busy;
  logic [JOB_SLOTS-1:0]  owned_q;
  logic                  initialized_q;

  initial initialized_q = 1'b0;

  bmt_job_slots u_slots (
    .clk                    (clk),
    .core_rst_n             (core_rst_n),
    .slots_fetch_free_valid (free_valid),
    .slots_fetch_free_slot  (free_slot),
    .slots_fetch_free_gen   (free_gen),
    .fetch_slots_alloc      (fetch_slots_alloc),
    .fetch_slots_entry      (fetch_slots_entry),
    .order_slots_fid        (order_slots_fid),
    .feed_slots_err_valid   (feed_slots_err_valid),
    .feed_slots_err_slot    (feed_slots_err_slot),
    .result_slots_slot      (result_slots_slot),
    .result_slots_gen       (result_slots_gen),
    .slots_result_valid     (result_valid),
    .slots_result_entry     (result_entry),
    .slots_result_err       (result_err),
    .result_slots_claim     (result_slots_claim),
    .result_slots_free      (result_slots_free),
    .order_slots_slot       (order_slots_slot),
    .order_slots_head       (order_slots_head),
    .order_slots_rel_end    (order_slots_rel_end),
    .slots_order_match      (order_match),
    .slots_order_err        (order_err),
    .slots_order_index      (order_index),
    .order_slots_end        (order_slots_end),
    .slots_all_busy         (all_busy)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!core_rst_n);
    end
  end

  // Use the table as the fetcher and the result writer do
  always_comb begin
    if (fetch_slots_alloc) begin
      assume (free_valid);
    end
    if (result_slots_free) begin
      assume (owned_q[result_slots_slot]);
    end
    if (order_slots_end) begin
      assume (owned_q[order_slots_slot]);
      assume (!(result_slots_free && (result_slots_slot == order_slots_slot)));
    end
  end

  // Follow the owner of every slot
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owned_q <= '0;
    end else begin
      if (result_slots_free) begin
        owned_q[result_slots_slot] <= 1'b0;
      end
      if (order_slots_end) begin
        owned_q[order_slots_slot] <= 1'b0;
      end
      if (fetch_slots_alloc) begin
        owned_q[free_slot] <= 1'b1;
      end
    end
  end

  // Offer only a free slot, lose none, and report ownership as followed
  always_ff @(posedge clk) begin
    if (initialized_q && core_rst_n) begin
      if (fetch_slots_alloc) begin
        assert (!owned_q[free_slot]);
      end
      assert (free_valid == !(&owned_q));
      assert (!result_valid || owned_q[result_slots_slot]);
      assert (!order_match || owned_q[order_slots_slot]);
      assert (all_busy == (|owned_q));
    end
  end

endmodule

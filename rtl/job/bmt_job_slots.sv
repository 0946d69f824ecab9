// Job slot table

module bmt_job_slots
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input  logic                  clk,
  input  logic                  core_rst_n,

  // Allocation by the fetcher
  output logic                  slots_fetch_free_valid,
  output logic [JOB_SLOT_W-1:0] slots_fetch_free_slot,
  output logic [JOB_GEN_W-1:0]  slots_fetch_free_gen,
  input  logic                  fetch_slots_alloc,
  input  job_slot_t             fetch_slots_entry,
  input  logic [JOB_FID_W-1:0]  order_slots_fid,

  // Read errors from the feeder
  input  logic                  feed_slots_err_valid,
  input  logic [JOB_SLOT_W-1:0] feed_slots_err_slot,

  // Lookup, claim and release by the result writer
  input  logic [JOB_SLOT_W-1:0] result_slots_slot,
  input  logic [JOB_GEN_W-1:0]  result_slots_gen,
  output logic                  slots_result_valid,
  output job_slot_t             slots_result_entry,
  output logic                  slots_result_err,
  input  logic                  result_slots_claim,
  input  logic                  result_slots_free,

  // Lookup and end of a job whose frame is released
  input  logic [JOB_SLOT_W-1:0] order_slots_slot,
  input  logic [JOB_FID_W-1:0]  order_slots_head,
  input  logic [JOB_FID_W-1:0]  order_slots_rel_end,
  output logic                  slots_order_match,
  output logic                  slots_order_err,
  output logic [JOB_IDX_W-1:0]  slots_order_index,
  input  logic                  order_slots_end,

  output logic                  slots_all_busy
);

  logic [JOB_SLOTS-1:0]                      valid_q;
  logic [JOB_SLOTS-1:0]                      err_q;
  logic [JOB_SLOTS-1:0]                      claimed_q;
  logic [JOB_SLOTS-1:0][JOB_GEN_W-1:0]       gen_q;
  logic [JOB_SLOTS-1:0][JOB_FID_W-1:0]       fid_q;
  logic [JOB_SLOTS-1:0][JOB_BEAT_ADDR_W-1:0] beat_q;
  logic [JOB_SLOTS-1:0][JOB_LEN_W-1:0]       size_q;
  logic [JOB_SLOTS-1:0][JOB_IDX_W-1:0]       index_q;
  logic [JOB_SLOTS-1:0]                      alloc_onehot;
  logic [JOB_SLOTS-1:0]                      free_onehot;
  logic [JOB_SLOTS-1:0]                      end_onehot;
  logic [JOB_SLOTS-1:0]                      err_onehot;
  logic [JOB_SLOTS-1:0]                      claim_onehot;
  logic [JOB_FID_W-1:0]                      result_fid;
  logic                                      result_released;

  // Pick the lowest free slot
  always_comb begin
    slots_fetch_free_slot = '0;
    for (int s = JOB_SLOTS - 1; s >= 0; s--) begin
      if (!valid_q[s]) begin
        slots_fetch_free_slot = JOB_SLOT_W'(s);
      end
    end
  end

  assign slots_fetch_free_valid = !(&valid_q);
  assign slots_fetch_free_gen = gen_q[slots_fetch_free_slot] + 1'b1;
  assign alloc_onehot = fetch_slots_alloc ? (JOB_SLOTS'(1) << slots_fetch_free_slot) : '0;
  assign free_onehot = result_slots_free ? (JOB_SLOTS'(1) << result_slots_slot) : '0;
  assign end_onehot = order_slots_end ? (JOB_SLOTS'(1) << order_slots_slot) : '0;
  assign err_onehot = feed_slots_err_valid ? (JOB_SLOTS'(1) << feed_slots_err_slot) : '0;
  assign claim_onehot = result_slots_claim ? (JOB_SLOTS'(1) << result_slots_slot) : '0;

  // Count the jobs of each slot as its generation
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_q <= '0;
      err_q <= '0;
      claimed_q <= '0;
      gen_q <= '0;
      fid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~free_onehot & ~end_onehot) | alloc_onehot;
      err_q <= (err_q & ~alloc_onehot) | err_onehot;
      claimed_q <= (claimed_q & ~alloc_onehot) | claim_onehot;
      if (fetch_slots_alloc) begin
        gen_q[slots_fetch_free_slot] <= slots_fetch_free_gen;
        fid_q[slots_fetch_free_slot] <= order_slots_fid;
      end
    end
  end

  // Entries carry no control state, so they are not reset
  always_ff @(posedge clk) begin
    if (fetch_slots_alloc) begin
      beat_q[slots_fetch_free_slot] <= fetch_slots_entry.res_beat;
      size_q[slots_fetch_free_slot] <= fetch_slots_entry.res_size;
      index_q[slots_fetch_free_slot] <= fetch_slots_entry.index;
    end
  end

  // A result takes a job in flight of its generation that has no result yet and whose
  // frame is not released
  assign result_fid = fid_q[result_slots_slot];
  assign result_released = (result_fid - order_slots_head) < (order_slots_rel_end - order_slots_head);
  assign slots_result_valid = valid_q[result_slots_slot] && !claimed_q[result_slots_slot]
                              && (gen_q[result_slots_slot] == result_slots_gen) && !result_released;
  assign slots_result_entry.res_beat = beat_q[result_slots_slot];
  assign slots_result_entry.res_size = size_q[result_slots_slot];
  assign slots_result_entry.index = index_q[result_slots_slot];
  assign slots_result_err = err_q[result_slots_slot];

  // The released frame's job still holds its slot and has no result
  assign slots_order_match = valid_q[order_slots_slot] && !claimed_q[order_slots_slot]
                             && (fid_q[order_slots_slot] == order_slots_head);
  assign slots_order_err = err_q[order_slots_slot];
  assign slots_order_index = index_q[order_slots_slot];

  assign slots_all_busy = |valid_q;

endmodule

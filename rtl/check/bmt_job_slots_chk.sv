// Job slot owners

module bmt_job_slots_chk
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input logic                  clk,
  input logic                  core_rst_n,
  input logic                  slots_fetch_free_valid,
  input logic [JOB_SLOT_W-1:0] slots_fetch_free_slot,
  input logic                  fetch_slots_alloc,
  input logic [JOB_SLOT_W-1:0] result_slots_slot,
  input logic                  slots_result_valid,
  input logic                  result_slots_free,
  input logic [JOB_SLOT_W-1:0] order_slots_slot,
  input logic                  order_slots_end,
  input logic                  slots_all_busy
);

  logic [JOB_SLOTS-1:0] owned_q;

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
        owned_q[slots_fetch_free_slot] <= 1'b1;
      end
    end
  end

  a_slot_alloc_free :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    fetch_slots_alloc |-> slots_fetch_free_valid && !owned_q[slots_fetch_free_slot])
  else $error("job slot %0d allocated while owned", slots_fetch_free_slot);

  a_slot_free_owned :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    result_slots_free |-> owned_q[result_slots_slot])
  else $error("job slot %0d freed without an owner", result_slots_slot);

  a_slot_end_owned :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    order_slots_end |-> owned_q[order_slots_slot]
                        && !(result_slots_free && (result_slots_slot == order_slots_slot)))
  else $error("job slot %0d ended without an owner or twice", order_slots_slot);

  a_slot_none_lost :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (slots_fetch_free_valid == !(&owned_q)) && (slots_all_busy == (|owned_q))
    && (!slots_result_valid || owned_q[result_slots_slot]))
  else $error("job slot table disagrees with its owners");

endmodule

// Window invariants

module bmt_ldm_window_chk
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  // A merge takes three grant cycles: read, wait for the data, write
  parameter int unsigned STARVE_BOUND = LANE_SLOTS * (3 * LANE_ACCESSES + 1)
      + (WINDOW_SLOTS - LANE_SLOTS) * (BLOCK_WORDS + 1),

  // Width of a load-store slot's payload flops
  parameter int unsigned LANE_PAYLOAD_W = 1
) (
  input logic                                              clk,
  input logic                                              rst_n,
  input logic       [ WINDOW_SLOTS-1:0]                    slot_valid_q,
  input logic       [ WINDOW_SLOTS-1:0]                    slot_alloc,
  input logic       [ WINDOW_SLOTS-1:0]                    slot_done,
  input logic       [ WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0] slot_grant,
  input logic       [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0] lane_grant,
  input logic       [ WINDOW_SLOTS-1:0][LANE_ACCESSES-1:0] lane_pend_q,
  input logic       [ WINDOW_SLOTS-1:0][LANE_ACCESSES-1:0] merge_pend_q,
  input logic       [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0] lane_first_q,
  input logic       [   LANE_SLOTS-1:0][DMEM_SUBBANKS-1:0] lane_cand_q,
  input logic       [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0][LANE_ACCESSES-1:0] lane_prior,
  input logic       [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0] merge_write,
  input logic       [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0][DMEM_SUBBANKS-1:0] lane_hot,
  input logic       [DMEM_SUBBANKS-1:0]                    ingress_window_take,
  input logic       [ WINDOW_SLOTS-1:0][ WINDOW_SLOTS-1:0] older_q,

  // Payload of every slot
  input logic       [   LANE_SLOTS-1:0][LANE_PAYLOAD_W-1:0] lane_slot_q,
  input ldm_word_t  [ WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0] slot_words,
  input ldm_meta_t  [ WINDOW_SLOTS-1:0]                    slot_meta
);

  localparam int unsigned WAIT_W = $clog2(STARVE_BOUND + 2);

  logic [DMEM_SUBBANKS-1:0][   WINDOW_SLOTS:0]                sb_grants;
  logic [   LANE_SLOTS-1:0][DMEM_SUBBANKS-1:0][LANE_ACCESSES-1:0] sb_lane_grants;
  logic [DMEM_SUBBANKS-1:0][   WINDOW_SLOTS-1:0]                   sb_merge_owner;
  logic [ WINDOW_SLOTS-1:0][       WAIT_W-1:0]                wait_q;
  logic [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0]                    owed;
  logic [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0]                    owed_first;
  logic [   LANE_SLOTS-1:0][DMEM_SUBBANKS-1:0]                    owed_sb;
  logic [ WINDOW_SLOTS-1:0][LANE_ACCESSES-1:0]                    merge_pend_past_q;

  // Gather the grants of every sub-bank
  always_comb begin
    sb_lane_grants = '0;
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      sb_grants[sb][WINDOW_SLOTS] = ingress_window_take[sb];
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        sb_grants[sb][slot] = slot_grant[slot][sb];
      end
      for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
        for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
          sb_lane_grants[slot][sb][access] = lane_grant[slot][access] && lane_hot[slot][access][sb];
        end
      end
    end
  end

  // Slots whose insert owes a merge write in each sub-bank
  always_comb begin
    sb_merge_owner = '0;
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
        for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
          sb_merge_owner[sb][slot] |= merge_pend_q[slot][access] && lane_hot[slot][access][sb];
        end
      end
    end
  end

  // Derive the first owed access of each sub-bank and the owed sub-banks
  // from the pending state of this cycle
  always_comb begin
    owed_sb = '0;
    for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
      owed[slot] = lane_pend_q[slot] | merge_pend_q[slot];
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        owed_first[slot][access] = owed[slot][access];
        for (int unsigned other = 0; other < LANE_ACCESSES; other++) begin
          if (owed[slot][other] && lane_prior[slot][access][other]) begin
            owed_first[slot][access] = 1'b0;
          end
        end
        for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
          if (owed[slot][access] && lane_hot[slot][access][sb]) begin
            owed_sb[slot][sb] = 1'b1;
          end
        end
      end
    end
  end

  // Count cycles in the window that ingress left free, and keep the owed
  // merge writes of the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      merge_pend_past_q <= '0;
    end else begin
      merge_pend_past_q <= merge_pend_q;
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        if (slot_alloc[slot]) begin
          wait_q[slot] <= '0;
        end else if (slot_valid_q[slot] && !(|ingress_window_take) && wait_q[slot] <= WAIT_W'(STARVE_BOUND)) begin
          wait_q[slot] <= wait_q[slot] + 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_slot
    a_no_double_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) slot_alloc[slot] |-> !slot_valid_q[slot])
    else $error("window slot %0d allocated while valid", slot);

    a_starvation :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q[slot] |-> wait_q[slot] <= WAIT_W'(STARVE_BOUND))
    else $error("window slot %0d waited past %0d cycles", slot, STARVE_BOUND);

    a_grant_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) (|slot_grant[slot]) |-> slot_valid_q[slot])
    else $error("grant to empty slot %0d", slot);

    a_done_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) slot_done[slot] |-> slot_valid_q[slot])
    else $error("completion of empty slot %0d", slot);

    // A free slot loads whatever request is offered, so its payload may only
    // change while it is free. The issue stage reads a retired slot's words
    // in the cycle after its last grant.
    if (slot < LANE_SLOTS) begin : g_lane_payload
      a_slot_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q[slot] |=> $stable(
          lane_slot_q[slot]
      ))
      else $error("payload of valid slot %0d changed", slot);
    end else begin : g_block_payload
      a_slot_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q[slot] |=> $stable(
          slot_words[slot]
      ) && $stable(
          slot_meta[slot]
      ))
      else $error("payload of valid slot %0d changed", slot);
    end

    for (genvar other = 0; other < WINDOW_SLOTS; other++) begin : g_other
      if (other != slot) begin : g_pair
        a_age_order :
        assert property (@(posedge clk) disable iff (!rst_n)
          (slot_valid_q[slot] && slot_valid_q[other]) |-> (older_q[slot][other] != older_q[other][slot]))
        else $error("slots %0d and %0d have no age order", slot, other);
      end
    end
  end

  for (genvar slot = 0; slot < LANE_SLOTS; slot++) begin : g_merge
    // The grant reads these copies, registered a cycle ahead
    a_first_registered :
    assert property (@(posedge clk) disable iff (!rst_n) lane_first_q[slot] == owed_first[slot])
    else
      $error(
          "slot %0d first accesses %h, owed first %h", slot, lane_first_q[slot], owed_first[slot]
      );

    a_cand_registered :
    assert property (@(posedge clk) disable iff (!rst_n) lane_cand_q[slot] == owed_sb[slot])
    else $error("slot %0d candidate sub-banks %h, owed %h", slot, lane_cand_q[slot], owed_sb[slot]);

    // A merge write granted two cycles after its read is issued when the
    // read data is at the RAM output
    a_merge_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|merge_write[slot]) |-> ((merge_write[slot] & ~(merge_pend_q[slot] & merge_pend_past_q[slot])) == '0))
    else $error("slot %0d wrote a merge before its read data arrived", slot);

    a_merge_needs_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|merge_write[slot]) |-> ((merge_write[slot] & ~lane_grant[slot] & ~merge_pend_q[slot]) == '0))
    else $error("slot %0d wrote a merge it did not owe", slot);
  end

  for (genvar req = 0; req < LDM_NUM_REQ; req++) begin : g_req
    a_one_retire :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        slot_done[REQ_FIRST_SLOT[req]+:REQ_NUM_SLOTS[req]]
    ))
    else $error("requester %0d retired two slots in one cycle", req);
  end

  for (genvar sb = 0; sb < DMEM_SUBBANKS; sb++) begin : g_sb
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sb_grants[sb]))
    else $error("sub-bank %0d granted %b", sb, sb_grants[sb]);

    // An insert keeps its sub-bank from its read to its write
    a_merge_atomic :
    assert property (@(posedge clk) disable iff (!rst_n) (|sb_merge_owner[sb]) |-> $onehot(
        sb_merge_owner[sb]
    ) && ((sb_grants[sb][WINDOW_SLOTS-1:0] & ~sb_merge_owner[sb]) == '0))
    else
      $error(
          "sub-bank %0d granted %b while slots %b owe a merge write",
          sb,
          sb_grants[sb],
          sb_merge_owner[sb]
      );

    for (genvar slot = 0; slot < LANE_SLOTS; slot++) begin : g_lane_slot
      a_one_lane :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sb_lane_grants[slot][sb]))
      else $error("sub-bank %0d granted lanes %b of slot %0d", sb, sb_lane_grants[slot][sb], slot);
    end
  end

endmodule

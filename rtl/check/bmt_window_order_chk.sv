// Window grants oldest first, once each, within a bound

module bmt_window_order_chk
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
(
  input logic                                       clk,
  input logic                                       rst_n,
  input logic [WINDOW_SLOTS-1:0]                    slot_alloc,
  input logic [WINDOW_SLOTS-1:0]                    slot_done,
  input logic [WINDOW_SLOTS-1:0]                    slot_valid_q,
  input logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0] slot_cand,
  input logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0] slot_grant,
  input logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0] block_pend_q,
  input logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0] block_grant,
  input logic [LANE_SLOTS-1:0][LANE_ACCESSES-1:0]   lane_pend_q,
  input logic [LANE_SLOTS-1:0][LANE_ACCESSES-1:0]   lane_grant,
  input logic [WINDOW_SLOTS-1:0][LANE_ACCESSES-1:0] merge_pend_q,
  input logic [LANE_SLOTS-1:0][LANE_ACCESSES-1:0][DMEM_SUBBANKS-1:0] lane_hot,
  input logic [DMEM_SUBBANKS-1:0]                   ingress_window_take
);

  localparam int unsigned RETIRE_WAIT = 2;

  // Cycles that ingress leaves a sub-bank free before an access in it is
  // granted: every access of the lane slots and one of every block slot. A
  // field insert holds its sub-bank for its read, the read data and its write.
  localparam int unsigned GRANT_BOUND = LANE_SLOTS * LANE_ACCESSES + WINDOW_SLOTS - LANE_SLOTS;
  localparam int unsigned INSERT_BOUND = 3 * LANE_SLOTS * LANE_ACCESSES + WINDOW_SLOTS - LANE_SLOTS;
  localparam int unsigned WAIT_W = $clog2(INSERT_BOUND + 2);

  logic [WINDOW_SLOTS-1:0][WINDOW_SLOTS-1:0]              older_q;
  logic [WINDOW_SLOTS-1:0][1:0]                           idle_q;
  logic [DMEM_SUBBANKS-1:0]                               sb_needed;
  logic [DMEM_SUBBANKS-1:0]                               sb_granted;
  logic [DMEM_SUBBANKS-1:0]                               sb_insert;
  logic [LANE_SLOTS-1:0][LANE_ACCESSES-1:0]               lane_earlier;
  logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0][WAIT_W-1:0] wait_q;
  logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]             insert_q;

  // Order every new slot behind the slots already in the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
      idle_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        if (slot_alloc[slot]) begin
          idle_q[slot] <= '0;
          for (int unsigned other = 0; other < WINDOW_SLOTS; other++) begin
            older_q[other][slot] <= slot_valid_q[other] && !slot_done[other];
            older_q[slot][other] <= 1'b0;
          end
        end else if (slot_valid_q[slot] && slot_cand[slot] == '0 && merge_pend_q[slot] == '0
                     && !slot_done[slot] && idle_q[slot] != 2'd3) begin
          idle_q[slot] <= idle_q[slot] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    sb_needed = '0;
    sb_granted = '0;
    for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
      sb_needed |= slot_valid_q[slot] ? slot_cand[slot] : '0;
      sb_granted |= slot_grant[slot];
    end
  end

  // Find the sub-banks that a field insert holds between its read and its write
  always_comb begin
    sb_insert = '0;
    for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        sb_insert |= merge_pend_q[slot][access] ? lane_hot[slot][access] : '0;
      end
    end
  end

  // Mark lane accesses that have an owed access before them in lane order in their sub-bank
  always_comb begin
    lane_earlier = '0;
    for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        for (int unsigned other = 0; other < LANE_ACCESSES; other++) begin
          if (lane_order(other) < lane_order(access)) begin
            lane_earlier[slot][access] |= (lane_pend_q[slot][other] || merge_pend_q[slot][other])
                && lane_hot[slot][other] == lane_hot[slot][access];
          end
        end
      end
    end
  end

  // Count the cycles each slot waits in each sub-bank that ingress leaves free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q   <= '0;
      insert_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        if (slot_alloc[slot]) begin
          wait_q[slot]   <= '0;
          insert_q[slot] <= '0;
        end else if (slot_valid_q[slot]) begin
          insert_q[slot] <= insert_q[slot] | sb_insert;
          for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
            if (slot_cand[slot][sb] && !ingress_window_take[sb] && wait_q[slot][sb] != '1) begin
              wait_q[slot][sb] <= wait_q[slot][sb] + 1'b1;
            end
          end
        end
      end
    end
  end

  a_window_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sb_needed & ~ingress_window_take & ~sb_granted) == '0)
  else
    $error(
        "sub-banks %h needed, free of ingress and not granted",
        sb_needed & ~ingress_window_take & ~sb_granted
    );

  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_slot
    a_window_grant_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_grant[slot] & ~slot_cand[slot]) == '0) && ((block_grant[slot] & ~block_pend_q[slot]) == '0))
    else $error("window slot %0d granted a sub-bank it does not need", slot);

    a_window_done_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_done[slot] |-> ((block_pend_q[slot] & ~block_grant[slot]) == '0))
    else $error("window slot %0d retired with block accesses owed", slot);

    a_window_retire_wait :
    assert property (@(posedge clk) disable iff (!rst_n) idle_q[slot] <= 2'(RETIRE_WAIT))
    else $error("finished window slot %0d not retired", slot);

    for (genvar sb = 0; sb < DMEM_SUBBANKS; sb++) begin : g_sb
      a_window_grant_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        (slot_valid_q[slot] && slot_cand[slot][sb]) |->
          wait_q[slot][sb] < WAIT_W'((insert_q[slot][sb] || sb_insert[sb]) ? INSERT_BOUND : GRANT_BOUND))
      else
        $error(
            "window slot %0d waited %0d free cycles in sub-bank %0d", slot, wait_q[slot][sb], sb
        );
    end

    for (genvar other = 0; other < WINDOW_SLOTS; other++) begin : g_other
      if (other != slot) begin : g_pair
        a_window_oldest_first :
        assert property (@(posedge clk) disable iff (!rst_n)
          (slot_valid_q[other] && older_q[other][slot]) |-> ((slot_grant[slot] & slot_cand[other]) == '0))
        else $error("window slot %0d granted a sub-bank that older slot %0d needs", slot, other);
      end
    end
  end

  for (genvar slot = 0; slot < LANE_SLOTS; slot++) begin : g_lane
    a_window_lane_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (lane_grant[slot] & ~(lane_pend_q[slot] | merge_pend_q[slot])) == '0)
    else $error("window slot %0d granted a lane access it does not owe", slot);

    a_window_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n) (lane_grant[slot] & lane_earlier[slot]) == '0)
    else
      $error(
          "window slot %0d granted lanes %h out of lane order",
          slot,
          lane_grant[slot] & lane_earlier[slot]
      );

    a_window_lane_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_done[slot] |-> ((lane_pend_q[slot] & ~lane_grant[slot]) == '0))
    else $error("window slot %0d retired with lane accesses owed", slot);
  end

endmodule

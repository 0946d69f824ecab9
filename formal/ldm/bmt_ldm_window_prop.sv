// Data memory window grants oldest first, once each, and keeps making progress

module bmt_ldm_window_prop
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  parameter int unsigned LANES_USED = 4
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic       [LDM_NUM_REQ-1:0]         all_window_valid,
  input ldm_entry_t [LDM_NUM_REQ-1:0]         decode_window_entry,
  input logic       [DMEM_SUBBANKS-1:0]       ingress_window_take
);

  localparam int unsigned RETIRE_WAIT = 2;

  logic        [LDM_NUM_REQ-1:0]                              window_ready;
  logic        [DMEM_SUBBANKS-1:0]                            ram_en;
  ldm_sb_req_t [DMEM_SUBBANKS-1:0]                            ram_word;
  logic        [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]          block_cap;
  logic        [LANE_SLOTS-1:0][LANE_ACCESSES-1:0]            lane_cap;
  logic        [LANE_SLOTS-1:0][LANE_ACCESSES-1:0][SB_W-1:0]  lane_sb;
  logic        [WINDOW_SLOTS-1:0]                             done;
  ldm_meta_t   [WINDOW_SLOTS-1:0]                             meta;
  logic        [WINDOW_SLOTS-1:0]                             slot_valid;

  logic [WINDOW_SLOTS-1:0]                      alloc;
  logic [WINDOW_SLOTS-1:0][LDM_NUM_REQ-1:0]     alloc_from;
  logic [WINDOW_SLOTS-1:0]                      valid_q;
  logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]   block_q;
  logic [LANE_SLOTS-1:0][LANE_ACCESSES-1:0]     lane_q;
  logic [WINDOW_SLOTS-1:0][WINDOW_SLOTS-1:0]    older_q;
  logic [WINDOW_SLOTS-1:0][1:0]                 idle_q;
  logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]   need;
  logic [LANE_SLOTS-1:0][DMEM_SUBBANKS-1:0]     lane_sb_grant;
  logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]   grant;
  logic [DMEM_SUBBANKS-1:0][WINDOW_SLOTS+LANE_SLOTS*LANE_ACCESSES:0] sb_users;
  logic                                         initialized_q;

  initial initialized_q = 1'b0;

  bmt_ldm_window u_window (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .all_window_valid        (all_window_valid),
    .window_all_ready        (window_ready),
    .decode_window_entry     (decode_window_entry),
    .ingress_window_take     (ingress_window_take),
    .ingress_window_words    ('0),
    .ram_window_rdata        ('0),
    .window_ram_en_q         (ram_en),
    .window_ram_word_q       (ram_word),
    .window_return_block_cap (block_cap),
    .window_return_lane_cap  (lane_cap),
    .window_return_lane_sb   (lane_sb),
    .window_return_done      (done),
    .window_return_meta      (meta),
    .window_slot_valid_q     (slot_valid)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
  end

  // Offer reads without field inserts, so that every grant shows on the return ports.
  // Lane requests come from the first requester only, with their accesses in lane order.
  always_comb begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      assume (!decode_window_entry[req].meta.write);
      assume (decode_window_entry[req].lane_merge == '0);
      if (req != 0 || decode_window_entry[req].lane_pend != '0) begin
        assume (decode_window_entry[req].lane_pend == '0 || decode_window_entry[req].block_pend == '0);
      end
      if (req != 0) begin
        assume (decode_window_entry[req].lane_pend == '0);
      end
      for (int unsigned access = LANES_USED; access < LANE_ACCESSES; access++) begin
        assume (!decode_window_entry[req].lane_pend[access]);
      end
      for (int unsigned access = 0; access < LANES_USED; access++) begin
        assume (decode_window_entry[req].lane_hot[access]
                == (DMEM_SUBBANKS'(1) << decode_window_entry[req].lane_sb[access]));
        assume (decode_window_entry[req].lane_same[access]
                == (decode_window_entry[req].lane_pend[access] ? (LANE_ACCESSES'(1) << access) : '0));
        for (int unsigned other = 0; other < LANES_USED; other++) begin
          assume (decode_window_entry[req].lane_prior[access][other]
                  == (other < access
                      && decode_window_entry[req].lane_sb[access] == decode_window_entry[req].lane_sb[other]));
        end
      end
    end
  end

  // Find the slot each accepted request takes: the lowest free one of its requester
  always_comb begin
    alloc = '0;
    alloc_from = '0;
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      logic found;
      found = 1'b0;
      for (int unsigned index = 0; index < REQ_NUM_SLOTS[req]; index++) begin
        if (!found && !valid_q[REQ_FIRST_SLOT[req]+index]) begin
          found = 1'b1;
          alloc[REQ_FIRST_SLOT[req]+index] = all_window_valid[req] && window_ready[req];
          alloc_from[REQ_FIRST_SLOT[req]+index][req] = 1'b1;
        end
      end
    end
  end

  // Sub-banks each slot still needs, and the grants seen on the return ports
  always_comb begin
    lane_sb_grant = '0;
    for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
      need[slot] = block_q[slot];
    end
    for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
      for (int unsigned access = 0; access < LANE_ACCESSES; access++) begin
        if (lane_q[slot][access]) begin
          need[slot][lane_sb[slot][access]] = 1'b1;
        end
        if (lane_cap[slot][access]) begin
          lane_sb_grant[slot][lane_sb[slot][access]] = 1'b1;
        end
      end
    end
    for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
      grant[slot] = block_cap[slot] | ((slot < LANE_SLOTS) ? lane_sb_grant[slot] : '0);
    end
  end

  // Count the users of every sub-bank in this cycle
  always_comb begin
    sb_users = '0;
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      sb_users[sb][0] = ingress_window_take[sb];
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        sb_users[sb][1+slot] = block_cap[slot][sb];
      end
      for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
        for (int unsigned access = 0; access < LANE_ACCESSES; access++) begin
          sb_users[sb][1+WINDOW_SLOTS+slot*LANE_ACCESSES+access] = lane_cap[slot][access]
              && lane_sb[slot][access] == SB_W'(sb);
        end
      end
    end
  end

  // Follow slots, pending accesses and age from the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      block_q <= '0;
      lane_q <= '0;
      older_q <= '0;
      idle_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        if (alloc[slot]) begin
          valid_q[slot] <= 1'b1;
          idle_q[slot] <= '0;
          for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
            if (alloc_from[slot][req]) begin
              block_q[slot] <= decode_window_entry[req].block_pend;
              if (slot < LANE_SLOTS) begin
                lane_q[slot] <= decode_window_entry[req].lane_pend;
              end
            end
          end
          for (int unsigned other = 0; other < WINDOW_SLOTS; other++) begin
            older_q[other][slot] <= valid_q[other] && !done[other];
            older_q[slot][other] <= 1'b0;
          end
        end else begin
          if (done[slot]) begin
            valid_q[slot] <= 1'b0;
          end
          block_q[slot] <= block_q[slot] & ~block_cap[slot];
          if (slot < LANE_SLOTS) begin
            lane_q[slot] <= lane_q[slot] & ~lane_cap[slot];
          end
          if (valid_q[slot] && need[slot] == '0 && !done[slot] && idle_q[slot] != 2'd3) begin
            idle_q[slot] <= idle_q[slot] + 2'd1;
          end
        end
      end
    end
  end

  // Check the grants of every cycle
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert (slot_valid == valid_q);
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        // Grant only what is owed, and only once
        assert ((block_cap[slot] & ~block_q[slot]) == '0);
        if (slot < LANE_SLOTS) begin
          assert ((lane_cap[slot] & ~lane_q[slot]) == '0);
        end
        // Retire only a slot whose accesses are all granted, this cycle's included
        if (done[slot]) begin
          assert (valid_q[slot]);
          assert ((block_q[slot] & ~block_cap[slot]) == '0);
          if (slot < LANE_SLOTS) begin
            assert ((lane_q[slot] & ~lane_cap[slot]) == '0);
          end
        end
        // Retire a finished slot within two cycles, behind older ones of its requester
        assert (idle_q[slot] <= 2'(RETIRE_WAIT));
        // Grant no sub-bank that an older slot still needs
        for (int unsigned other = 0; other < WINDOW_SLOTS; other++) begin
          if (valid_q[other] && older_q[other][slot]) begin
            assert ((grant[slot] & need[other]) == '0);
          end
        end
      end
      // Serve the lanes of one slot in a sub-bank in lane order
      for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
        for (int unsigned access = 0; access < LANE_ACCESSES; access++) begin
          for (int unsigned other = 0; other < access; other++) begin
            if (lane_cap[slot][access] && lane_sb[slot][other] == lane_sb[slot][access]) begin
              assert (!lane_q[slot][other]);
            end
          end
        end
      end
      for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
        // One user per sub-bank, ingress first
        assert ((sb_users[sb] & (sb_users[sb] - 1'b1)) == '0);
        // Leave no sub-bank idle that a slot needs and ingress leaves free
        if (!ingress_window_take[sb]) begin
          for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
            if (valid_q[slot] && need[slot][sb]) begin
              assert (sb_users[sb] != '0);
            end
          end
        end
      end
    end
  end

  // Show that the depth reaches a conflict resolved by age and a retired lane request
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      cover (valid_q[3] && valid_q[6] && older_q[6][3] && block_q[3][0] && block_q[6][0]
             && block_cap[6][0]);
      cover (done[0] && lane_q[0][1] && lane_q[0][0] == 1'b0 && lane_sb[0][1] == lane_sb[0][0]);
    end
  end

endmodule

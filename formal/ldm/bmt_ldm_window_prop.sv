// Data memory window grants oldest first, once each, within a bound, and
// issues each grant with its own request's word

module bmt_ldm_window_prop
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  parameter int unsigned NUM_SUBBANKS  = 4,
  parameter int unsigned NUM_ACCESSES  = 4,
  parameter bit          FIELD_INSERTS = 1'b0
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic       [           1:0]   all_window_valid,
  input ldm_entry_t [           1:0]   decode_window_entry,
  input logic       [NUM_SUBBANKS-1:0]   ingress_window_take,
  input ldm_word_t  [NUM_SUBBANKS-1:0]   ingress_words,
  input logic       [NUM_SUBBANKS-1:0][LANE_W-1:0] ram_rdata
);

  // Two requesters of two slots each; the first one's slots take lane requests
  localparam int unsigned NUM_REQ = 2;
  localparam int unsigned NUM_WINDOW_SLOTS = 4;
  localparam int unsigned NUM_LANE_SLOTS = 2;
  localparam int unsigned FIRST_SLOT[NUM_REQ] = '{0, 2};
  localparam int unsigned SLOT_COUNT[NUM_REQ] = '{2, 2};
  localparam bit WRITE_DATA[NUM_REQ] = '{1'b1, 1'b0};
  localparam int unsigned SLOT_LANES = NUM_ACCESSES / 2;

  // Worst case ahead of an access in its sub-bank: every access of the lane
  // slots and one of every block slot. An insert takes three grant cycles of
  // its sub-bank: read, read data, write.
  localparam int unsigned LANE_COST = FIELD_INSERTS ? 3 : 1;
  localparam int unsigned GRANT_BOUND = LANE_COST * NUM_LANE_SLOTS * NUM_ACCESSES + NUM_WINDOW_SLOTS
      - NUM_LANE_SLOTS;
  localparam int unsigned WAIT_W = $clog2(2 * GRANT_BOUND + 1);
  localparam int unsigned RETIRE_WAIT = 2;
  localparam int unsigned LAST_SB = NUM_SUBBANKS - 1;
  localparam int unsigned SLOT_WORDS = (NUM_ACCESSES > NUM_SUBBANKS) ? NUM_ACCESSES : NUM_SUBBANKS;

  // Access that a grant must bring to the RAM input register
  typedef struct packed {
    logic                  en;
    logic                  we;
    ldm_word_t             word;
    logic [LANE_W-1:0]     keep;
  } issue_expect_t;

  logic        [NUM_REQ-1:0]                                    window_ready;
  ldm_grant_t  [NUM_SUBBANKS-1:0]                               grant_q;
  ldm_word_t   [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]         issue_words;
  logic        [NUM_WINDOW_SLOTS-1:0]                           issue_write;
  ldm_word_t   [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]           issue_lane_words;
  logic        [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][LANE_W-1:0] issue_merge_bits;
  ldm_word_t   [NUM_SUBBANKS-1:0]                               ingress_words_q;
  logic        [NUM_SUBBANKS-1:0]                               ram_en;
  ldm_sb_req_t [NUM_SUBBANKS-1:0]                               ram_word;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]         block_cap;
  logic        [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]           lane_cap;
  logic        [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][SB_W-1:0] lane_sb;
  logic        [NUM_WINDOW_SLOTS-1:0]                           done;
  ldm_meta_t   [NUM_WINDOW_SLOTS-1:0]                           meta;
  logic        [NUM_WINDOW_SLOTS-1:0]                           slot_valid;

  logic [NUM_WINDOW_SLOTS-1:0]                               alloc;
  logic [NUM_WINDOW_SLOTS-1:0][NUM_REQ-1:0]                  alloc_from;
  logic [NUM_WINDOW_SLOTS-1:0]                               valid_q;
  logic [NUM_WINDOW_SLOTS-1:0]                               write_q;
  logic [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]             block_q;
  logic [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]               lane_q;
  logic [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]               merge_q;
  logic [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]               insert_q;
  logic [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]               fresh_q;
  logic [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][SB_W-1:0]     lane_sb_q;
  logic [NUM_WINDOW_SLOTS-1:0][NUM_WINDOW_SLOTS-1:0]         older_q;
  logic [NUM_WINDOW_SLOTS-1:0][1:0]                          idle_q;
  logic [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]               insert_read;
  logic [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]             need;
  logic [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0][WAIT_W-1:0] owed;
  logic [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0][WAIT_W-1:0] ahead;
  logic [NUM_SUBBANKS-1:0][NUM_LANE_SLOTS*NUM_ACCESSES-1:0]  sb_inserts;
  logic [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]               lane_first;
  logic [NUM_REQ-1:0][NUM_ACCESSES-1:0]                      entry_first;
  logic [NUM_REQ-1:0][NUM_SUBBANKS-1:0]                      entry_need;
  logic [NUM_LANE_SLOTS-1:0][NUM_SUBBANKS-1:0]               lane_need;
  logic [NUM_SUBBANKS-1:0]                                   sb_fresh;
  logic [NUM_SUBBANKS-1:0]                                   sb_held;
  logic [NUM_SUBBANKS-1:0][NUM_WINDOW_SLOTS:0]               sb_users;
  ldm_word_t   [NUM_WINDOW_SLOTS-1:0][SLOT_WORDS-1:0]          words_q;
  logic        [NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][LANE_W-1:0] bits_q;
  issue_expect_t [NUM_SUBBANKS-1:0]                             grant_expect;
  issue_expect_t [NUM_SUBBANKS-1:0]                             grant_expect_q;
  issue_expect_t [NUM_SUBBANKS-1:0]                             issue_expect;
  issue_expect_t [NUM_SUBBANKS-1:0]                             issue_expect_q;
  logic                                                      initialized_q;

  initial initialized_q = 1'b0;

  bmt_ldm_window #(
    .NUM_REQ         (NUM_REQ),
    .NUM_WINDOW_SLOTS(NUM_WINDOW_SLOTS),
    .NUM_LANE_SLOTS  (NUM_LANE_SLOTS),
    .NUM_SUBBANKS    (NUM_SUBBANKS),
    .NUM_ACCESSES    (NUM_ACCESSES),
    .FIRST_SLOT      (FIRST_SLOT),
    .SLOT_COUNT      (SLOT_COUNT),
    .WRITE_DATA      (WRITE_DATA)
  ) u_window (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .all_window_valid        (all_window_valid),
    .window_all_ready        (window_ready),
    .decode_window_entry     (decode_window_entry),
    .ingress_window_take     (ingress_window_take),
    .window_issue_grant_q    (grant_q),
    .window_issue_words      (issue_words),
    .window_issue_write      (issue_write),
    .window_issue_lane_words (issue_lane_words),
    .window_issue_merge_bits (issue_merge_bits),
    .window_return_block_cap (block_cap),
    .window_return_lane_cap  (lane_cap),
    .window_return_lane_sb   (lane_sb),
    .window_return_done      (done),
    .window_return_meta      (meta),
    .window_slot_valid_q     (slot_valid)
  );

  bmt_ldm_issue #(
    .NUM_WINDOW_SLOTS(NUM_WINDOW_SLOTS),
    .NUM_LANE_SLOTS  (NUM_LANE_SLOTS),
    .NUM_SUBBANKS    (NUM_SUBBANKS),
    .NUM_ACCESSES    (NUM_ACCESSES)
  ) u_issue (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .window_issue_grant_q   (grant_q),
    .window_issue_words     (issue_words),
    .window_issue_write     (issue_write),
    .window_issue_lane_words(issue_lane_words),
    .window_issue_merge_bits(issue_merge_bits),
    .ingress_issue_words_q  (ingress_words_q),
    .ram_issue_rdata        (ram_rdata),
    .issue_ram_en_q         (ram_en),
    .issue_ram_word_q       (ram_word)
  );

  // Hold the ingress words of a take for the issue stage, as the data memory does
  always_ff @(posedge clk) begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      if (ingress_window_take[sb]) begin
        ingress_words_q[sb] <= ingress_words[sb];
      end
    end
  end

  // Position of a lane access in lane order, as the decoder orders them
  function automatic int unsigned lane_rank(input int unsigned access);
    return (access < SLOT_LANES) ? 2 * access : 2 * (access - SLOT_LANES) + 1;
  endfunction

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
  end

  // Find the first pending access of each sub-bank of a decoded request, and
  // the sub-banks it needs, as the decoder gives them
  always_comb begin
    entry_need = '0;
    for (int unsigned req = 0; req < NUM_REQ; req++) begin
      for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
        entry_first[req][access] = decode_window_entry[req].lane_pend[access];
        if (decode_window_entry[req].lane_pend[access]) begin
          entry_need[req][decode_window_entry[req].lane_sb[access]] = 1'b1;
        end
        for (int unsigned other = 0; other < NUM_ACCESSES; other++) begin
          if (decode_window_entry[req].lane_pend[other] && lane_rank(other) < lane_rank(access)
              && decode_window_entry[req].lane_sb[other] == decode_window_entry[req].lane_sb[access]) begin
            entry_first[req][access] = 1'b0;
          end
        end
      end
    end
  end

  // Offer reads and writes, and field inserts where the task asks for them. A
  // request is a block or lanes, lanes come from the first requester, and an
  // insert merges into a pending lane write. Reads of one word are not shared.
  always_comb begin
    for (int unsigned req = 0; req < NUM_REQ; req++) begin
      if (!FIELD_INSERTS) begin
        assume (decode_window_entry[req].lane_merge[NUM_ACCESSES-1:0] == '0);
      end
      assume (decode_window_entry[req].lane_pend[NUM_ACCESSES-1:0] == '0
              || decode_window_entry[req].block_pend[NUM_SUBBANKS-1:0] == '0);
      assume ((decode_window_entry[req].lane_merge[NUM_ACCESSES-1:0]
               & ~decode_window_entry[req].lane_pend[NUM_ACCESSES-1:0]) == '0);
      if (decode_window_entry[req].lane_merge[NUM_ACCESSES-1:0] != '0) begin
        assume (decode_window_entry[req].meta.write);
      end
      if (req != LDM_REQ_LSU) begin
        assume (decode_window_entry[req].lane_pend[NUM_ACCESSES-1:0] == '0);

        // Place the rows of a block one further below the rotation, as the decoder does
        assume (decode_window_entry[req].meta.rotate < SB_W'(NUM_SUBBANKS));
        for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
          assume (decode_window_entry[req].words[sb].row
                  == decode_window_entry[req].words[LAST_SB].row
                     + ROW_MAX_W'(SB_W'(sb) < decode_window_entry[req].meta.rotate));
        end
      end
      assume (decode_window_entry[req].lane_first[NUM_ACCESSES-1:0] == entry_first[req]);
      assume (decode_window_entry[req].lane_cand[NUM_SUBBANKS-1:0] == entry_need[req]);
      for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
        assume (decode_window_entry[req].lane_sb[access] < SB_W'(NUM_SUBBANKS));
        assume (decode_window_entry[req].lane_hot[access][NUM_SUBBANKS-1:0]
                == (NUM_SUBBANKS'(1) << decode_window_entry[req].lane_sb[access]));
        for (int unsigned other = 0; other < NUM_ACCESSES; other++) begin
          assume (decode_window_entry[req].lane_same[access][other]
                  == (other == access && decode_window_entry[req].lane_pend[access]));
          assume (decode_window_entry[req].lane_prior[access][other]
                  == (lane_rank(other) < lane_rank(access)
                      && decode_window_entry[req].lane_sb[access] == decode_window_entry[req].lane_sb[other]));
        end
      end
    end
  end

  // Find the slot each accepted request takes: the lowest free one of its requester
  always_comb begin
    alloc = '0;
    alloc_from = '0;
    for (int unsigned req = 0; req < NUM_REQ; req++) begin
      logic found;
      found = 1'b0;
      for (int unsigned index = 0; index < SLOT_COUNT[req]; index++) begin
        if (!found && !valid_q[FIRST_SLOT[req]+index]) begin
          found = 1'b1;
          alloc[FIRST_SLOT[req]+index] = all_window_valid[req] && window_ready[req];
          alloc_from[FIRST_SLOT[req]+index][req] = 1'b1;
        end
      end
    end
  end

  // Weigh what each slot still owes in each sub-bank: an insert three grant
  // cycles before its read, two after it, and one once its read data is held
  always_comb begin
    insert_read = '0;
    sb_inserts = '0;
    sb_fresh = '0;
    sb_held = '0;
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      need[slot] = block_q[slot];
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        owed[slot][sb] = WAIT_W'(block_q[slot][sb]);
      end
    end
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      insert_read[slot] = u_window.lane_grant[slot] & lane_q[slot] & merge_q[slot];
      for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
        if (lane_q[slot][access] || insert_q[slot][access]) begin
          need[slot][lane_sb_q[slot][access]] = 1'b1;
        end
        if (lane_q[slot][access]) begin
          owed[slot][lane_sb_q[slot][access]] += merge_q[slot][access] ? WAIT_W'(3) : WAIT_W'(1);
        end
        if (insert_q[slot][access]) begin
          owed[slot][lane_sb_q[slot][access]] += fresh_q[slot][access] ? WAIT_W'(2) : WAIT_W'(1);
          sb_inserts[lane_sb_q[slot][access]][slot*NUM_ACCESSES+access] = 1'b1;
          sb_fresh[lane_sb_q[slot][access]] |= fresh_q[slot][access];
          sb_held[lane_sb_q[slot][access]] |= !fresh_q[slot][access];
        end
      end
    end
  end

  // Find the first owed access of each sub-bank, in lane order, and the
  // sub-banks that the lanes of each slot owe
  always_comb begin
    lane_need = '0;
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
        lane_first[slot][access] = lane_q[slot][access] || insert_q[slot][access];
        if (lane_q[slot][access] || insert_q[slot][access]) begin
          lane_need[slot][lane_sb_q[slot][access]] = 1'b1;
        end
        for (int unsigned other = 0; other < NUM_ACCESSES; other++) begin
          if ((lane_q[slot][other] || insert_q[slot][other]) && lane_rank(other) < lane_rank(access)
              && lane_sb_q[slot][other] == lane_sb_q[slot][access]) begin
            lane_first[slot][access] = 1'b0;
          end
        end
      end
    end
  end

  // Add up the grant cycles owed in each sub-bank by a slot and the slots older than it
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        ahead[slot][sb] = owed[slot][sb];
        for (int unsigned other = 0; other < NUM_WINDOW_SLOTS; other++) begin
          if (valid_q[other] && older_q[other][slot]) begin
            ahead[slot][sb] += owed[other][sb];
          end
        end
      end
    end
  end

  // Collect the grants of every sub-bank, ingress first
  always_comb begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      sb_users[sb][0] = ingress_window_take[sb];
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        sb_users[sb][1+slot] = u_window.slot_grant[slot][sb];
      end
    end
  end

  // Follow slots, pending accesses, inserts and age from the window's grants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      write_q  <= '0;
      block_q  <= '0;
      lane_q   <= '0;
      insert_q <= '0;
      fresh_q  <= '0;
      older_q  <= '0;
      idle_q   <= '0;
      wait_q   <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        if (alloc[slot]) begin
          valid_q[slot] <= 1'b1;
          idle_q[slot]  <= '0;
          wait_q[slot]  <= '0;
          for (int unsigned req = 0; req < NUM_REQ; req++) begin
            if (alloc_from[slot][req]) begin
              write_q[slot] <= WRITE_DATA[req] && decode_window_entry[req].meta.write;
              block_q[slot] <= decode_window_entry[req].block_pend[NUM_SUBBANKS-1:0];
              if (slot < NUM_LANE_SLOTS) begin
                lane_q[slot] <= decode_window_entry[req].lane_pend[NUM_ACCESSES-1:0];
                insert_q[slot] <= '0;
                fresh_q[slot] <= '0;
              end
            end
          end
          for (int unsigned other = 0; other < NUM_WINDOW_SLOTS; other++) begin
            older_q[other][slot] <= (valid_q[other] && !done[other]) || (alloc[other] && other < slot);
            older_q[slot][other] <= alloc[other] && slot < other;
          end
        end else begin
          if (done[slot]) begin
            valid_q[slot] <= 1'b0;
          end
          block_q[slot] <= block_q[slot] & ~u_window.block_grant[slot];
          if (slot < NUM_LANE_SLOTS) begin
            lane_q[slot] <= lane_q[slot] & ~u_window.lane_grant[slot];
            insert_q[slot] <= (insert_q[slot] & ~u_window.merge_write[slot]) | insert_read[slot];
            fresh_q[slot] <= insert_read[slot];
          end
          if (valid_q[slot] && need[slot] == '0 && !done[slot] && idle_q[slot] != 2'd3) begin
            idle_q[slot] <= idle_q[slot] + 2'd1;
          end
          for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
            if (valid_q[slot] && need[slot][sb] && !ingress_window_take[sb]
                && wait_q[slot][sb] != '1) begin
              wait_q[slot][sb] <= wait_q[slot][sb] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Keep the sub-bank, insert flag and merge mask of every lane access and
  // the words of every slot, captured with the request. The copies are taken
  // on allocation only, because the window also loads a free slot's payload
  // in cycles that bring no request.
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      if (alloc[slot]) begin
        lane_sb_q[slot] <= decode_window_entry[LDM_REQ_LSU].lane_sb[NUM_ACCESSES-1:0];
        merge_q[slot]   <= decode_window_entry[LDM_REQ_LSU].lane_merge[NUM_ACCESSES-1:0];
        bits_q[slot]    <= decode_window_entry[LDM_REQ_LSU].merge_bits[NUM_ACCESSES-1:0];
      end
    end
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      for (int unsigned req = 0; req < NUM_REQ; req++) begin
        if (alloc[slot] && alloc_from[slot][req]) begin
          words_q[slot] <= decode_window_entry[req].words[SLOT_WORDS-1:0];
        end
      end
    end
  end

  // Find the access of each grant from the copies: ingress, a block word, a
  // lane access, or the write of an insert whose read data is held
  always_comb begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      grant_expect[sb] = '0;
      if (ingress_window_take[sb]) begin
        grant_expect[sb].en = 1'b1;
        grant_expect[sb].we = 1'b1;
        grant_expect[sb].word = ingress_words[sb];
      end
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        if (u_window.block_grant[slot][sb]) begin
          grant_expect[sb].en |= 1'b1;
          grant_expect[sb].we |= write_q[slot];
          grant_expect[sb].word |= words_q[slot][sb];
        end
      end
      for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
        for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
          if (u_window.lane_grant[slot][access] && lane_sb_q[slot][access] == SB_W'(sb)
              && (lane_q[slot][access] || (insert_q[slot][access] && !fresh_q[slot][access]))) begin
            grant_expect[sb].en |= 1'b1;
            grant_expect[sb].we |= write_q[slot] && !(lane_q[slot][access] && merge_q[slot][access]);
            grant_expect[sb].word |= words_q[slot][access];
            if (insert_q[slot][access]) begin
              grant_expect[sb].keep |= ~bits_q[slot][access];
            end
          end
        end
      end
    end
  end

  // Merge the RAM output of the issue cycle into an insert write
  always_comb begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      issue_expect[sb] = grant_expect_q[sb];
      issue_expect[sb].word.wdata |= ram_rdata[sb] & grant_expect_q[sb].keep;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_expect_q <= '0;
      issue_expect_q <= '0;
    end else begin
      grant_expect_q <= grant_expect;
      issue_expect_q <= issue_expect;
    end
  end

  // Issue each grant with its own request's word, two cycles after the grant
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        assert (ram_en[sb] == issue_expect_q[sb].en
                && (!issue_expect_q[sb].en || (ram_word[sb].we == issue_expect_q[sb].we
                    && ram_word[sb].row == issue_expect_q[sb].word.row
                    && (!issue_expect_q[sb].we || (ram_word[sb].be == issue_expect_q[sb].word.be
                        && ram_word[sb].wdata == issue_expect_q[sb].word.wdata)))));
      end
    end
  end

  // Check the grants of every cycle
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert (slot_valid == valid_q);
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        // Show the grants of reads on the return ports
        if (valid_q[slot]) begin
          assert (meta[slot].write == write_q[slot]);
          assert (block_cap[slot] == (write_q[slot] ? '0 : u_window.block_grant[slot]));
        end

        // Grant only what is owed, so never twice, and retire only when nothing is owed
        assert ((u_window.block_grant[slot] & ~block_q[slot]) == '0);
        if (done[slot]) begin
          assert ((block_q[slot] & ~u_window.block_grant[slot]) == '0);
        end

        // Retire a finished slot within two cycles, behind older ones of its requester
        assert (idle_q[slot] <= 2'(RETIRE_WAIT));
        if (slot < NUM_LANE_SLOTS) begin
          if (valid_q[slot]) begin
            assert (lane_sb[slot] == lane_sb_q[slot]);
            assert (lane_cap[slot] == (write_q[slot] ? '0 : u_window.lane_grant[slot]));
          end
          assert ((u_window.lane_grant[slot] & ~(lane_q[slot] | insert_q[slot])) == '0);
          if (done[slot]) begin
            assert ((lane_q[slot] & ~u_window.lane_grant[slot]) == '0);
            assert (insert_read[slot] == '0);
            assert ((insert_q[slot] & ~u_window.merge_write[slot]) == '0);
          end

          // Write an insert only once its read data is held
          assert ((u_window.merge_write[slot] & ~(insert_q[slot] & ~fresh_q[slot])) == '0);
        end

        for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
          if (valid_q[slot] && need[slot][sb]) begin
            // Grant every access by the last of GRANT_BOUND cycles that ingress leaves its sub-bank free
            assert (wait_q[slot][sb] < WAIT_W'(GRANT_BOUND));

            // Spend every such cycle on this slot or an older one
            assert (wait_q[slot][sb] + ahead[slot][sb] <= WAIT_W'(GRANT_BOUND));
          end
        end

        // Grant no sub-bank that an older slot still needs
        for (int unsigned other = 0; other < NUM_WINDOW_SLOTS; other++) begin
          if (valid_q[other] && older_q[other][slot]) begin
            assert ((u_window.slot_grant[slot] & need[other]) == '0);
          end
        end
      end

      // Serve the lanes of one slot in a sub-bank in lane order
      for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
        for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
          for (int unsigned other = 0; other < NUM_ACCESSES; other++) begin
            if (lane_rank(other) < lane_rank(access) && u_window.lane_grant[slot][access]
                && lane_sb_q[slot][other] == lane_sb_q[slot][access]) begin
              assert (!lane_q[slot][other] && !insert_q[slot][other]);
            end
          end
        end
      end

      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        // One user per sub-bank, ingress first, and one insert at a time
        assert ((sb_users[sb] & (sb_users[sb] - 1'b1)) == '0);
        assert ((sb_inserts[sb] & (sb_inserts[sb] - 1'b1)) == '0);

        // Give the sub-bank of an insert to no other slot and no other access
        for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
          for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
            if (insert_q[slot][access] && lane_sb_q[slot][access] == SB_W'(sb)) begin
              for (int unsigned other = 0; other < NUM_WINDOW_SLOTS; other++) begin
                if (other != slot) begin
                  assert (!u_window.slot_grant[other][sb]);
                  assert (!(valid_q[other] && older_q[other][slot] && need[other][sb]));
                end
              end
              for (int unsigned next = 0; next < NUM_ACCESSES; next++) begin
                if (next != access && lane_sb_q[slot][next] == SB_W'(sb)) begin
                  assert (!u_window.lane_grant[slot][next]);
                  assert (!(lane_q[slot][next] && lane_rank(next) < lane_rank(access)));
                end
              end
            end
          end
        end

        // Leave no sub-bank idle that a slot needs and ingress leaves free
        if (!ingress_window_take[sb]) begin
          for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
            if (valid_q[slot] && need[slot][sb]) begin
              assert (sb_users[sb] != '0);
            end
          end
        end
      end
    end
  end

  // Tie the window's own state to the state followed from its grants, so that
  // induction starts only from states that the window can reach
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        assert (u_window.merge_read_q[sb] == sb_fresh[sb]);
        assert (u_window.merge_held_q[sb] == sb_held[sb]);
      end
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        assert (u_window.block_pend_q[slot] == block_q[slot]);
        assert (valid_q[slot] || block_q[slot] == '0);
        assert (!u_window.older_q[slot][slot] && !older_q[slot][slot]);
        if (slot < NUM_LANE_SLOTS) begin
          assert (u_window.lane_pend_q[slot] == lane_q[slot]);
          assert (u_window.merge_pend_q[slot] == insert_q[slot]);
          assert (valid_q[slot] || (lane_q[slot] == '0 && insert_q[slot] == '0));
          assert (block_q[slot] == '0 || (lane_q[slot] == '0 && insert_q[slot] == '0));
          assert ((lane_q[slot] & insert_q[slot]) == '0);
          assert ((fresh_q[slot] & ~insert_q[slot]) == '0);
          assert ((insert_q[slot] & ~merge_q[slot]) == '0);
          assert (u_window.lane_first_q[slot] == lane_first[slot]);
          assert (u_window.lane_cand_q[slot] == lane_need[slot]);
        end else begin
          assert (u_window.lane_pend_q[slot] == '0);
          assert (u_window.merge_pend_q[slot] == '0);
        end
        for (int unsigned other = 0; other < NUM_WINDOW_SLOTS; other++) begin
          if (valid_q[slot] && valid_q[other] && other != slot) begin
            assert (u_window.older_q[other][slot] == older_q[other][slot]);
            assert (older_q[other][slot] != older_q[slot][other]);
            for (int unsigned third = 0; third < NUM_WINDOW_SLOTS; third++) begin
              if (valid_q[third] && older_q[other][slot] && older_q[slot][third]) begin
                assert (older_q[other][third]);
              end
            end
          end
        end
      end
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        if (valid_q[slot]) begin
          assert (issue_write[slot] == write_q[slot]);
          for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
            assert (issue_words[slot][sb].row == words_q[slot][sb].row);
            if (write_q[slot]) begin
              assert (issue_words[slot][sb].be == words_q[slot][sb].be);
              assert (issue_words[slot][sb].wdata == words_q[slot][sb].wdata);
            end
          end
        end
      end
      for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
        if (valid_q[slot]) begin
          assert (u_window.lane_slot_q[slot].words == words_q[slot]);
          assert (u_window.lane_slot_q[slot].merge_bits == bits_q[slot]);
          assert (u_window.lane_slot_q[slot].lane_merge == merge_q[slot]);
          assert (FIELD_INSERTS || merge_q[slot] == '0);
          for (int unsigned access = 0; access < NUM_ACCESSES; access++) begin
            assert (lane_sb_q[slot][access] < SB_W'(NUM_SUBBANKS));
            assert (u_window.lane_hot[slot][access] == (NUM_SUBBANKS'(1) << lane_sb_q[slot][access]));
            assert (!(lane_q[slot][access] || insert_q[slot][access])
                    || u_window.lane_same[slot][access][access]);
            for (int unsigned other = 0; other < NUM_ACCESSES; other++) begin
              assert (u_window.lane_prior[slot][access][other]
                      == (lane_rank(other) < lane_rank(access)
                          && lane_sb_q[slot][access] == lane_sb_q[slot][other]));
              if (other != access) begin
                assert (!u_window.lane_same[slot][access][other]);
              end
            end
          end
        end
      end
    end
  end

  // Show a sub-bank conflict resolved by age, the bound reached, an insert
  // written while another slot needs its sub-bank, and an insert write that
  // reaches the RAM input register with the held read data
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      cover (valid_q[0] && valid_q[2] && older_q[2][0] && need[0][LAST_SB] && need[2][LAST_SB]
             && u_window.slot_grant[2][LAST_SB]);
      cover (valid_q[3] && need[3][LAST_SB] && wait_q[3][LAST_SB] == WAIT_W'(GRANT_BOUND - 1)
             && u_window.slot_grant[3][LAST_SB]);
      if (FIELD_INSERTS) begin
        cover (insert_q[0] != '0 && valid_q[1] && need[1][0] && need[0][0] && u_window.merge_write[0] != '0);
        cover (ram_en[0] && ram_word[0].we && issue_expect_q[0].keep != '0 && ram_rdata[0] != '0);
      end
    end
  end

endmodule

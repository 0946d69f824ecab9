// Arbiter window with fixed slots and an age matrix

module bmt_ldm_window
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  // Window size; the formal proof builds a small window
  parameter int unsigned NUM_REQ          = LDM_NUM_REQ,
  parameter int unsigned NUM_WINDOW_SLOTS = WINDOW_SLOTS,
  parameter int unsigned NUM_LANE_SLOTS   = LANE_SLOTS,
  parameter int unsigned NUM_SUBBANKS     = DMEM_SUBBANKS,
  parameter int unsigned NUM_ACCESSES     = LANE_ACCESSES,

  // Requester layout, in requester order
  parameter int unsigned FIRST_SLOT[NUM_REQ] = REQ_FIRST_SLOT,
  parameter int unsigned SLOT_COUNT[NUM_REQ] = REQ_NUM_SLOTS,
  parameter bit          WRITE_DATA[NUM_REQ] = REQ_WRITES
) (
  input logic clk,
  input logic rst_n,

  // Requests, decoded in the acceptance cycle
  input  logic       [NUM_REQ-1:0] all_window_valid,
  output logic       [NUM_REQ-1:0] window_all_ready,
  input  ldm_entry_t [NUM_REQ-1:0] decode_window_entry,

  // Sub-banks taken by the ingress write of this cycle
  input logic [NUM_SUBBANKS-1:0] ingress_window_take,

  // Grants of each sub-bank, registered, and the slot words they select
  output ldm_grant_t [    NUM_SUBBANKS-1:0]                                 window_issue_grant_q,
  output ldm_word_t  [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]             window_issue_words,
  output logic       [NUM_WINDOW_SLOTS-1:0]                               window_issue_write,
  output ldm_word_t  [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]             window_issue_lane_words,
  output logic       [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][LANE_W-1:0] window_issue_merge_bits,

  // Grants and completions of this cycle, for the return network
  output logic      [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]           window_return_block_cap,
  output logic      [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]           window_return_lane_cap,
  output logic      [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][SB_W-1:0] window_return_lane_sb,
  output logic      [NUM_WINDOW_SLOTS-1:0]                             window_return_done,
  output ldm_meta_t [NUM_WINDOW_SLOTS-1:0]                             window_return_meta,

  output logic [NUM_WINDOW_SLOTS-1:0] window_slot_valid_q
);

  // Lane pairs and words of a load-store slot
  localparam int unsigned SLOT_LANES = NUM_ACCESSES / 2;
  localparam int unsigned NUM_PAIRS = NUM_ACCESSES * (NUM_ACCESSES - 1) / 2;
  localparam int unsigned SLOT_WORDS = (NUM_ACCESSES > NUM_SUBBANKS) ? NUM_ACCESSES : NUM_SUBBANKS;

  // Load-store slot, which holds a block or a lane request
  typedef struct packed {
    ldm_meta_t                                 meta;
    ldm_word_t [SLOT_WORDS-1:0]                words;
    logic [NUM_ACCESSES-1:0]                   lane_merge;
    logic [NUM_ACCESSES-1:0][LANE_W-1:0]       merge_bits;
    logic [NUM_ACCESSES-1:0][SB_W-1:0]         lane_sb;
    logic [NUM_ACCESSES-1:0][NUM_SUBBANKS-1:0] lane_hot;
    logic [NUM_PAIRS-1:0]                      prior_pairs;
    logic [NUM_ACCESSES-1:0]                   lane_en;
    logic [NUM_PAIRS-1:0]                      same_pairs;
  } lane_slot_t;

  // Requester that owns a window slot
  function automatic int unsigned owner_of(input int unsigned slot);
    int unsigned owner;
    owner = 0;
    for (int unsigned req = 0; req < NUM_REQ; req++) begin
      if (slot >= FIRST_SLOT[req]) begin
        owner = req;
      end
    end
    return owner;
  endfunction

  // First owed access of each sub-bank, in lane order
  function automatic logic [NUM_ACCESSES-1:0] first_owed(
      input logic [NUM_ACCESSES-1:0] owed, input logic [NUM_ACCESSES-1:0][NUM_ACCESSES-1:0] prior);
    logic [NUM_ACCESSES-1:0] first;
    for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
      first[access] = owed[access] && !(|(owed & prior[access]));
    end
    return first;
  endfunction

  // Sub-banks of the owed accesses
  function automatic logic [NUM_SUBBANKS-1:0] owed_subbanks(
      input logic [NUM_ACCESSES-1:0] owed, input logic [NUM_ACCESSES-1:0][NUM_SUBBANKS-1:0] hot);
    logic [NUM_SUBBANKS-1:0] cand;
    cand = '0;
    for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
      cand |= owed[access] ? hot[access] : '0;
    end
    return cand;
  endfunction

  // Refuse a window larger than the decoded request
  if (SLOT_WORDS > DMEM_SUBBANKS || NUM_ACCESSES > LANE_ACCESSES) begin : g_size_error
    $error(
        "window of %0d sub-banks and %0d accesses exceeds the decoded request",
        NUM_SUBBANKS,
        NUM_ACCESSES
    );
  end

  lane_slot_t  [  NUM_LANE_SLOTS-1:0]                                      lane_slot_q;
  ldm_word_t   [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]                    slot_words;
  ldm_meta_t   [NUM_WINDOW_SLOTS-1:0]                                      slot_meta;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][NUM_SUBBANKS-1:0] lane_hot;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][NUM_ACCESSES-1:0] lane_prior;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][NUM_ACCESSES-1:0] lane_same;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]                    block_pend_q;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_ACCESSES-1:0]                    lane_pend_q;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_ACCESSES-1:0]                    merge_pend_q;
  logic        [    NUM_SUBBANKS-1:0]                                      merge_read_q;
  logic        [    NUM_SUBBANKS-1:0]                                      merge_held_q;
  logic        [NUM_WINDOW_SLOTS-1:0]                                      slot_valid_q;
  logic                                                                    accept_en_q;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_WINDOW_SLOTS-1:0]                older_q;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]                    lane_first_q;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_SUBBANKS-1:0]                    lane_cand_q;

  logic        [NUM_WINDOW_SLOTS-1:0]                                      slot_alloc;
  logic        [NUM_WINDOW_SLOTS-1:0]                                      slot_load;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_REQ-1:0]                         slot_alloc_from;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]                    slot_cand;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]                    slot_grant;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]                    block_grant;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]                    lane_grant;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]                    lane_held;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]                    merge_read;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]                    merge_write;
  logic        [    NUM_SUBBANKS-1:0]                                      merge_read_sb;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_SUBBANKS-1:0][ACCESS_W-1:0]     lane_access_sb;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_SUBBANKS-1:0]                    lane_ready_sb;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_SUBBANKS-1:0]                    lane_read_sb;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_SUBBANKS-1:0]                    lane_write_sb;
  logic        [    NUM_SUBBANKS-1:0]                                      merge_write_sb;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]                    block_pend_next;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_ACCESSES-1:0]                    lane_pend_next;
  logic        [NUM_WINDOW_SLOTS-1:0][NUM_ACCESSES-1:0]                    merge_pend_next;
  logic        [NUM_WINDOW_SLOTS-1:0]                                      slot_finish;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]                    lane_owed_next;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]                    lane_first_next;
  logic        [  NUM_LANE_SLOTS-1:0][NUM_SUBBANKS-1:0]                    lane_cand_next;
  logic        [NUM_WINDOW_SLOTS-1:0]                                      slot_done;
  ldm_grant_t  [    NUM_SUBBANKS-1:0]                                      grant;
  logic        [    NUM_SUBBANKS-1:0]                                      grant_en_q;
  ldm_grant_t  [    NUM_SUBBANKS-1:0]                                      grant_q;

  // Take the lowest free slot of each requester
  always_comb begin
    slot_alloc = '0;
    slot_alloc_from = '0;
    slot_load = '0;
    window_all_ready = '0;
    for (int unsigned req = 0; req < NUM_REQ; req++) begin
      for (int unsigned index = 0; index < SLOT_COUNT[req]; index++) begin
        if (accept_en_q && !window_all_ready[req] && !slot_valid_q[FIRST_SLOT[req]+index]) begin
          window_all_ready[req] = 1'b1;
          slot_load[FIRST_SLOT[req]+index] = 1'b1;
          slot_alloc[FIRST_SLOT[req]+index] = all_window_valid[req];
          slot_alloc_from[FIRST_SLOT[req]+index][req] = all_window_valid[req];
        end
      end
    end
  end

  // Collect the sub-banks each slot still needs, from flops
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      slot_cand[slot] = block_pend_q[slot];
      if (slot < NUM_LANE_SLOTS) begin
        slot_cand[slot] |= lane_cand_q[slot];
      end
    end
  end

  // Grant every sub-bank to its oldest candidate unless ingress has it
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        slot_grant[slot][sb] = slot_cand[slot][sb] && !ingress_window_take[sb];
        for (int unsigned other = 0; other < NUM_WINDOW_SLOTS; other++) begin
          if (slot_cand[other][sb] && older_q[other][slot]) begin
            slot_grant[slot][sb] = 1'b0;
          end
        end
      end
      block_grant[slot] = slot_grant[slot] & block_pend_q[slot];
    end
  end

  // Serve the first owed access of a slot, in lane order, in each granted sub-bank
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
        lane_grant[slot][access] = lane_first_q[slot][access]
            && (|(slot_grant[slot] & lane_hot[slot][access]));
        lane_held[slot][access] = |(merge_held_q & lane_hot[slot][access]);
      end
    end
  end

  // Split lane grants into plain accesses and the two halves of a merge. A
  // merge write is granted two cycles after its read at the earliest, so
  // that it is issued when the read data is at the RAM output, and the
  // sub-bank makes no access in between.
  always_comb begin
    merge_read_sb  = '0;
    merge_write_sb = '0;
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      merge_read[slot] = lane_grant[slot] & lane_pend_q[slot] & lane_slot_q[slot].lane_merge;
      merge_write[slot] = lane_grant[slot] & merge_pend_q[slot] & lane_held[slot];
      for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
        merge_read_sb |= merge_read[slot][access] ? lane_hot[slot][access] : '0;
        merge_write_sb |= merge_write[slot][access] ? lane_hot[slot][access] : '0;
      end
    end
  end

  // Clear granted accesses and retire finished slots
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      block_pend_next[slot] = block_pend_q[slot] & ~block_grant[slot];
      lane_pend_next[slot]  = lane_pend_q[slot];
      merge_pend_next[slot] = merge_pend_q[slot];
      if (slot < NUM_LANE_SLOTS) begin
        lane_pend_next[slot]  = lane_pend_q[slot] & ~lane_grant[slot];
        merge_pend_next[slot] = (merge_pend_q[slot] & ~merge_write[slot]) | merge_read[slot];
      end
      slot_finish[slot] = slot_valid_q[slot] && !(|block_pend_next[slot]) && !(|lane_pend_next[slot])
          && !(|merge_pend_next[slot]);
    end
  end

  // Find the first accesses and candidate sub-banks of the next cycle, so
  // that the grant starts at flops. The write of a field insert is owed from
  // the moment the insert enters the window, so that no younger access to its
  // sub-bank passes between its read and its write.
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      lane_owed_next[slot]  = lane_pend_next[slot] | merge_pend_next[slot];
      lane_first_next[slot] = first_owed(lane_owed_next[slot], lane_prior[slot]);
      lane_cand_next[slot]  = owed_subbanks(lane_owed_next[slot], lane_hot[slot]);
    end
  end

  // Retire one slot per requester per cycle, the oldest first, so that responses never collide
  always_comb begin
    for (int unsigned req = 0; req < NUM_REQ; req++) begin
      for (int unsigned index = 0; index < SLOT_COUNT[req]; index++) begin
        slot_done[FIRST_SLOT[req]+index] = slot_finish[FIRST_SLOT[req]+index];
        for (int unsigned other = 0; other < SLOT_COUNT[req]; other++) begin
          if (slot_finish[FIRST_SLOT[req]+other]
              && older_q[FIRST_SLOT[req]+other][FIRST_SLOT[req]+index]) begin
            slot_done[FIRST_SLOT[req]+index] = 1'b0;
          end
        end
      end
    end
  end

  // Find, from flops only, the access each lane slot would make in each
  // sub-bank and whether it reads or writes a merge, so that the grant only
  // has to select a slot
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        lane_access_sb[slot][sb] = '0;
        lane_ready_sb[slot][sb] = 1'b0;
        lane_read_sb[slot][sb] = 1'b0;
        lane_write_sb[slot][sb] = 1'b0;
        for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
          if (lane_first_q[slot][access] && lane_hot[slot][access][sb]) begin
            lane_access_sb[slot][sb] |= ACCESS_W'(access);
            lane_ready_sb[slot][sb] |= lane_pend_q[slot][access] || merge_held_q[sb];
            lane_read_sb[slot][sb] |= lane_pend_q[slot][access] && lane_slot_q[slot].lane_merge[access];
            lane_write_sb[slot][sb] |= merge_pend_q[slot][access];
          end
        end
      end
    end
  end

  // Select the grant of each sub-bank: ingress, a block word or a lane access
  always_comb begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      grant[sb] = '0;
      if (ingress_window_take[sb]) begin
        grant[sb].en = 1'b1;
        grant[sb].ingress = 1'b1;
      end else begin
        for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
          if (block_grant[slot][sb]) begin
            grant[sb].en |= 1'b1;
            grant[sb].slot |= WINDOW_SLOT_W'(slot);
          end
        end
        for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
          if (slot_grant[slot][sb] && lane_ready_sb[slot][sb]) begin
            grant[sb].en |= 1'b1;
            grant[sb].lane |= 1'b1;
            grant[sb].merge_read |= lane_read_sb[slot][sb];
            grant[sb].merge_write |= lane_write_sb[slot][sb];
            grant[sb].slot |= WINDOW_SLOT_W'(slot);
            grant[sb].access |= lane_access_sb[slot][sb];
          end
        end
      end
    end
  end

  // Register the grants for the issue stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_en_q <= '0;
    end else begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        grant_en_q[sb] <= grant[sb].en;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      if (grant[sb].en) begin
        grant_q[sb] <= grant[sb];
      end
    end
  end

  always_comb begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      window_issue_grant_q[sb] = grant_q[sb];
      window_issue_grant_q[sb].en = grant_en_q[sb];
    end
  end

  // Follow each merge read until its write may be granted. The wrapper holds
  // read data until the next read, and the merge keeps its sub-bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_read_q <= '0;
      merge_held_q <= '0;
    end else begin
      merge_read_q <= merge_read_sb;
      merge_held_q <= (merge_held_q & ~merge_write_sb) | merge_read_q;
    end
  end

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  // Slot state and pending accesses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      block_pend_q <= '0;
      lane_pend_q  <= '0;
      merge_pend_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        if (slot_alloc[slot]) begin
          slot_valid_q[slot] <= 1'b1;
          block_pend_q[slot] <= '0;
          lane_pend_q[slot]  <= '0;
          merge_pend_q[slot] <= '0;
          for (int unsigned req = 0; req < NUM_REQ; req++) begin
            if (slot_alloc_from[slot][req]) begin
              block_pend_q[slot] <= decode_window_entry[req].block_pend[NUM_SUBBANKS-1:0];
              if (slot < NUM_LANE_SLOTS) begin
                lane_pend_q[slot] <= decode_window_entry[req].lane_pend[NUM_ACCESSES-1:0];
              end
            end
          end
        end else if (slot_valid_q[slot]) begin
          slot_valid_q[slot] <= !slot_done[slot];
          block_pend_q[slot] <= block_pend_next[slot];
          lane_pend_q[slot]  <= lane_pend_next[slot];
          merge_pend_q[slot] <= merge_pend_next[slot];
        end
      end
    end
  end

  // Register the first accesses and candidate sub-banks of the lane slots;
  // a new request brings them decoded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_first_q <= '0;
      lane_cand_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
        if (slot_alloc[slot]) begin
          lane_first_q[slot] <= decode_window_entry[LDM_REQ_LSU].lane_first[NUM_ACCESSES-1:0];
          lane_cand_q[slot]  <= decode_window_entry[LDM_REQ_LSU].lane_cand[NUM_SUBBANKS-1:0];
        end else if (slot_valid_q[slot]) begin
          lane_first_q[slot] <= lane_first_next[slot];
          lane_cand_q[slot]  <= lane_cand_next[slot];
        end
      end
    end
  end

  // Capture a load-store request with its lane fields; keep only the
  // non-zero half of the prior matrix and one half of the same-word matrix.
  // The slot that would take the next request loads whether or not one is
  // offered, because the request valid arrives late and would otherwise
  // drive the enable of every payload flop.
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      if (slot_load[slot]) begin
        lane_slot_q[slot].meta <= decode_window_entry[LDM_REQ_LSU].meta;
        lane_slot_q[slot].words <= decode_window_entry[LDM_REQ_LSU].words[SLOT_WORDS-1:0];
        lane_slot_q[slot].lane_merge <= decode_window_entry[LDM_REQ_LSU].lane_merge[NUM_ACCESSES-1:0];
        lane_slot_q[slot].merge_bits <= decode_window_entry[LDM_REQ_LSU].merge_bits[NUM_ACCESSES-1:0];
        lane_slot_q[slot].lane_sb <= decode_window_entry[LDM_REQ_LSU].lane_sb[NUM_ACCESSES-1:0];
        for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
          lane_slot_q[slot].lane_hot[access]
              <= decode_window_entry[LDM_REQ_LSU].lane_hot[access][NUM_SUBBANKS-1:0];
          lane_slot_q[slot].lane_en[access] <= decode_window_entry[LDM_REQ_LSU].lane_same[access][access];
          for (int unsigned other = 0; other < NUM_ACCESSES; other++) begin
            if (lane_order(other, SLOT_LANES) < lane_order(access, SLOT_LANES)) begin
              lane_slot_q[slot].prior_pairs[pair_bit(access, other, SLOT_LANES)]
                  <= decode_window_entry[LDM_REQ_LSU].lane_prior[access][other];
              lane_slot_q[slot].same_pairs[pair_bit(access, other, SLOT_LANES)]
                  <= decode_window_entry[LDM_REQ_LSU].lane_same[access][other];
            end
          end
        end
      end
    end
  end

  // Expand the triangles of every lane slot
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      lane_hot[slot] = lane_slot_q[slot].lane_hot;
      for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
        for (int unsigned other = 0; other < NUM_ACCESSES; other++) begin
          lane_prior[slot][access][other] = 1'b0;
          if (lane_order(other, SLOT_LANES) < lane_order(access, SLOT_LANES)) begin
            lane_prior[slot][access][other] =
                lane_slot_q[slot].prior_pairs[pair_bit(access, other, SLOT_LANES)];
          end
          if (other == access) begin
            lane_same[slot][access][other] = lane_slot_q[slot].lane_en[access];
          end else begin
            lane_same[slot][access][other] =
                lane_slot_q[slot].same_pairs[pair_bit(access, other, SLOT_LANES)];
          end
        end
      end
    end
  end

  // Words and metadata of the load-store slots
  for (genvar slot = 0; slot < NUM_LANE_SLOTS; slot++) begin : g_lane_slot
    assign slot_words[slot] = lane_slot_q[slot].words[NUM_SUBBANKS-1:0];
    assign slot_meta[slot]  = lane_slot_q[slot].meta;
    assign window_issue_lane_words[slot] = lane_slot_q[slot].words[NUM_ACCESSES-1:0];
    assign window_issue_merge_bits[slot] = lane_slot_q[slot].merge_bits;
  end

  // Block slots of the other requesters
  for (genvar slot = NUM_LANE_SLOTS; slot < NUM_WINDOW_SLOTS; slot++) begin : g_block_slot
    localparam int unsigned OWNER = owner_of(slot);

    ldm_block_slot_t                     block_slot_q;
    ldm_block_data_t [NUM_SUBBANKS-1:0] block_data;
    ldm_word_t       [NUM_SUBBANKS-1:0] words;
    ldm_meta_t                           meta;

    // Capture a block request. The last sub-bank always holds the first row of
    // the block, because no rotation carries it into the next row.
    always_ff @(posedge clk) begin
      if (slot_load[slot]) begin
        block_slot_q.write <= WRITE_DATA[OWNER] && decode_window_entry[OWNER].meta.write;
        block_slot_q.tag <= decode_window_entry[OWNER].meta.tag;
        block_slot_q.rotate <= decode_window_entry[OWNER].meta.rotate;
        block_slot_q.offset <= decode_window_entry[OWNER].meta.offset;
        block_slot_q.rsp_mask <= decode_window_entry[OWNER].meta.rsp_mask;
        block_slot_q.row <= decode_window_entry[OWNER].words[NUM_SUBBANKS-1].row;
      end
    end

    // Keep write data only for a requester that writes
    if (WRITE_DATA[OWNER]) begin : g_write_data
      ldm_block_data_t [NUM_SUBBANKS-1:0] block_data_q;

      always_ff @(posedge clk) begin
        if (slot_load[slot]) begin
          for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
            block_data_q[sb].be <= decode_window_entry[OWNER].words[sb].be;
            block_data_q[sb].wdata <= decode_window_entry[OWNER].words[sb].wdata;
          end
        end
      end

      assign block_data = block_data_q;
    end else begin : g_read_only
      assign block_data = '0;
    end

    // Place the row in every sub-bank, one row further below the rotation
    always_comb begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        words[sb].row = (SB_W'(sb) < block_slot_q.rotate) ? block_slot_q.row + ROW_MAX_W'(1) : block_slot_q.row;
        words[sb].be = block_data[sb].be;
        words[sb].wdata = block_data[sb].wdata;
      end
    end

    // Rebuild the metadata; a block slot serves every request as a block
    always_comb begin
      meta = '0;
      meta.write = block_slot_q.write;
      meta.kind = LDM_BLOCK;
      meta.tag = block_slot_q.tag;
      meta.rotate = block_slot_q.rotate;
      meta.offset = block_slot_q.offset;
      meta.rsp_mask = block_slot_q.rsp_mask;
    end

    assign slot_words[slot] = words;
    assign slot_meta[slot]  = meta;
  end

  // Order a new slot behind every valid slot; lower slots are older within one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
        if (slot_alloc[slot]) begin
          for (int unsigned other = 0; other < NUM_WINDOW_SLOTS; other++) begin
            older_q[other][slot] <= (slot_valid_q[other] && !slot_done[other])
                || (slot_alloc[other] && other < slot);
            older_q[slot][other] <= slot_alloc[other] && slot < other;
          end
        end
      end
    end
  end

  // Hand grants and completions to the return network
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      window_return_block_cap[slot] = slot_meta[slot].write ? '0 : block_grant[slot];
      window_return_meta[slot] = slot_meta[slot];
    end
    window_return_lane_cap = '0;
    for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
      window_return_lane_sb[slot] = lane_slot_q[slot].lane_sb;
      for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
        for (int unsigned leader = 0; leader < NUM_ACCESSES; leader++) begin
          if (lane_grant[slot][leader] && lane_same[slot][leader][access]
              && !lane_slot_q[slot].meta.write) begin
            window_return_lane_cap[slot][access] = 1'b1;
          end
        end
      end
    end
  end

  // Hand the slot words to the issue stage
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
      window_issue_words[slot] = slot_words[slot];
      window_issue_write[slot] = slot_meta[slot].write;
    end
  end

  assign window_return_done  = slot_done;
  assign window_slot_valid_q = slot_valid_q;

endmodule

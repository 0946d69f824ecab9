// Request decode ahead of the window

module bmt_ldm_decode
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  parameter bit LANES = 1'b0
) (
  input  ldm_req_t   req,
  output ldm_entry_t entry
);

  localparam int unsigned STREAM_BYTES = BLOCK_WORDS * WORD_BYTES;
  localparam int unsigned PAIR_W = 2 * LANE_W;

  logic      [   DMEM_WORD_W-1:0]                      block_word;
  logic      [STREAM_BYTES*8-1:0]                      stream_data;
  logic      [  STREAM_BYTES-1:0]                      stream_strb;
  logic      [        VBYTES-1:0]                      block_strb;
  ldm_word_t [ DMEM_SUBBANKS-1:0]                      block_words;
  logic      [ DMEM_SUBBANKS-1:0]                      block_pend;
  logic      [        VBYTES-1:0]                      lane_byte_en;

  // Word accesses of a lane request
  logic      [ LANE_ACCESSES-1:0][    DMEM_WORD_W-1:0] access_word;
  logic      [ LANE_ACCESSES-1:0]                      access_en;
  logic      [ LANE_ACCESSES-1:0][               5:0]  access_order;
  logic      [     NUM_LANES-1:0][      NUM_LANES-1:0] first_equal;
  logic      [     NUM_LANES-1:0][      NUM_LANES-1:0] next_equal;
  logic      [ LANE_ACCESSES-1:0]                      access_leader;
  logic      [ LANE_ACCESSES-1:0]                      access_need;

  // Insert bits of each access
  logic      [        LANE_W-1:0]                      width_ones;
  logic      [ LANE_ACCESSES-1:0][         LANE_W-1:0] insert_bits;
  logic      [ LANE_ACCESSES-1:0][         LANE_W-1:0] insert_data;
  logic      [ LANE_ACCESSES-1:0][     WORD_BYTES-1:0] insert_be;
  logic      [ LANE_ACCESSES-1:0][     WORD_BYTES-1:0] insert_full;
  logic      [     NUM_LANES-1:0][         PAIR_W-1:0] pair_bits;
  logic      [     NUM_LANES-1:0][         PAIR_W-1:0] pair_data;
  logic      [ LANE_ACCESSES-1:0][  LANE_ACCESSES-1:0] words_equal;

  assign block_word  = req.addr[DMEM_ADDR_W-1:2];

  // Shift the block to word alignment
  assign stream_data = {{(STREAM_BYTES - VBYTES) * 8{1'b0}}, req.wdata} << (8 * req.addr[1:0]);
  // Read all 64 bytes for a block read without strobes
  assign block_strb  = (!req.write && req.strb == '0) ? '1 : req.strb;
  assign stream_strb = {{(STREAM_BYTES - VBYTES) {1'b0}}, block_strb} << req.addr[1:0];

  // Place the words in their sub-banks
  assign block_words = place_words(stream_data, stream_strb, block_word);

  always_comb begin
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      block_pend[sb] = |block_words[sb].be;
    end
  end

  // Expand lane enables to bytes
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_byte_en[lane*WORD_BYTES+:WORD_BYTES] = {WORD_BYTES{req.lane_en[lane]}};
    end
  end

  // List the words of every lane; a field lane may add the next word
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      access_word[lane] = req.lane_word[lane];
      access_word[NUM_LANES+lane] = req.lane_word[lane] + DMEM_WORD_W'(1);
      access_en[lane] = req.lane_en[lane];
      access_en[NUM_LANES+lane] = req.lane_en[lane] && req.field.valid && req.field.lane_next[lane];
      access_order[lane] = 6'(2 * lane);
      access_order[NUM_LANES+lane] = 6'(2 * lane + 1);
    end
  end

  // Compare first words with first words, and second words with first words
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned other = 0; other < NUM_LANES; other++) begin
        first_equal[lane][other] = req.lane_word[lane] == req.lane_word[other];
        next_equal[lane][other]  = access_word[NUM_LANES+lane] == req.lane_word[other];
      end
    end
    for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
      for (int unsigned other = 0; other < LANE_ACCESSES; other++) begin
        if ((access < NUM_LANES) == (other < NUM_LANES)) begin
          words_equal[access][other] = first_equal[access%NUM_LANES][other%NUM_LANES];
        end else if (access >= NUM_LANES) begin
          words_equal[access][other] = next_equal[access%NUM_LANES][other%NUM_LANES];
        end else begin
          words_equal[access][other] = next_equal[other%NUM_LANES][access%NUM_LANES];
        end
      end
    end
  end

  // Shift each insert value and its bit mask into the lane's two words
  always_comb begin
    width_ones = (req.field.width >= FIELD_WIDTH_W'(LANE_W)) ? '1 : ~({LANE_W{1'b1}} << req.field.width);
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      pair_bits[lane] = {{LANE_W{1'b0}}, width_ones} << req.field.lane_shift[lane];
      pair_data[lane] = {{LANE_W{1'b0}}, req.wdata[lane*LANE_W+:LANE_W] & width_ones}
          << req.field.lane_shift[lane];
      insert_bits[lane] = swap_bytes(pair_bits[lane][PAIR_W-1:LANE_W]);
      insert_bits[NUM_LANES+lane] = swap_bytes(pair_bits[lane][LANE_W-1:0]);
      insert_data[lane] = swap_bytes(pair_data[lane][PAIR_W-1:LANE_W]);
      insert_data[NUM_LANES+lane] = swap_bytes(pair_data[lane][LANE_W-1:0]);
    end
    for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
      for (int unsigned index = 0; index < WORD_BYTES; index++) begin
        insert_be[access][index] = |insert_bits[access][8*index+:8];
        insert_full[access][index] = &insert_bits[access][8*index+:8];
      end
    end
  end

  // Build the window entry
  always_comb begin
    entry = '0;
    entry.meta.write = req.write;
    entry.meta.kind = req.kind;
    entry.meta.tag = req.tag;
    entry.meta.rotate = block_word[SB_W-1:0];
    entry.meta.offset = req.addr[1:0];
    access_leader = '0;
    access_need = '0;
    if (LANES && req.kind == LDM_LANES) begin
      entry.meta.rsp_mask = req.write ? '0 : lane_byte_en;
      entry.meta.field = req.field.valid;
      entry.meta.width = req.field.width;
      entry.meta.shift = req.field.lane_shift;

      // Place every access and compare it with the others
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        entry.words[access].row = access_word[access][DMEM_WORD_W-1:SB_W];
        entry.lane_sb[access] = access_word[access][SB_W-1:0];
        entry.lane_hot[access] = {{(DMEM_SUBBANKS - 1) {1'b0}}, 1'b1} << access_word[access][SB_W-1:0];
        for (int unsigned other = 0; other < LANE_ACCESSES; other++) begin
          entry.lane_same[access][other] = access_en[access] && access_en[other] && words_equal[access][other];
          entry.lane_prior[access][other] = (access_order[other] < access_order[access])
              && (access_word[access][SB_W-1:0] == access_word[other][SB_W-1:0]);
        end
      end

      // Write data and byte enables; a field insert merges partly written bytes
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        if (req.field.valid) begin
          entry.words[access].be = insert_be[access];
          entry.words[access].wdata = insert_data[access];
          entry.merge_bits[access] = insert_bits[access];
          entry.lane_merge[access] = req.write && access_en[access]
              && (|(insert_be[access] & ~insert_full[access]));
        end else if (access < NUM_LANES) begin
          entry.words[access].be = req.strb[access*WORD_BYTES+:WORD_BYTES];
          entry.words[access].wdata = req.wdata[access*LANE_W+:LANE_W];
        end
      end

      // Reads of one word are served once, by the first access in lane order
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        access_leader[access] = access_en[access];
        for (int unsigned other = 0; other < LANE_ACCESSES; other++) begin
          if (entry.lane_same[access][other] && access_order[other] < access_order[access]) begin
            access_leader[access] = 1'b0;
          end
        end
        if (req.write) begin
          entry.lane_pend[access] = access_en[access] && (|entry.words[access].be);
        end else begin
          entry.lane_pend[access] = access_leader[access];
        end
      end

      // Find the first pending access of each sub-bank and the sub-banks
      // pending. The first enabled access of a sub-bank always leads its word,
      // so a read takes both from the lane enables and skips the word compares,
      // which come too late for the window's registers.
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        access_need[access] = access_en[access] && (!req.write || (|entry.words[access].be));
      end
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        entry.lane_first[access] = access_need[access] && !(|(access_need & entry.lane_prior[access]));
        entry.lane_cand |= access_need[access] ? entry.lane_hot[access] : '0;
      end
    end else begin
      entry.meta.rsp_mask = req.write ? '0 : block_strb;
      entry.words = block_words;
      entry.block_pend = block_pend;
    end
  end

endmodule

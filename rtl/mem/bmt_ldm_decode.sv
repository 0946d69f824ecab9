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

  logic      [   DMEM_WORD_W-1:0] block_word;
  logic      [STREAM_BYTES*8-1:0] stream_data;
  logic      [  STREAM_BYTES-1:0] stream_strb;
  logic      [        VBYTES-1:0] block_strb;
  ldm_word_t [ DMEM_SUBBANKS-1:0] block_words;
  logic      [ DMEM_SUBBANKS-1:0] block_pend;
  logic      [        VBYTES-1:0] lane_byte_en;
  logic      [     NUM_LANES-1:0] lane_leader;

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

  // Build the window entry
  always_comb begin
    entry = '0;
    entry.meta.write = req.write;
    entry.meta.kind = req.kind;
    entry.meta.tag = req.tag;
    entry.meta.rotate = block_word[SB_W-1:0];
    entry.meta.offset = req.addr[1:0];
    lane_leader = '0;
    if (LANES && req.kind == LDM_LANES) begin
      entry.meta.rsp_mask = req.write ? '0 : lane_byte_en;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        entry.words[lane].row = req.lane_word[lane][DMEM_WORD_W-1:SB_W];
        entry.words[lane].be = req.strb[lane*WORD_BYTES+:WORD_BYTES];
        entry.words[lane].wdata = req.wdata[lane*LANE_W+:LANE_W];
        entry.lane_sb[lane] = req.lane_word[lane][SB_W-1:0];
        entry.lane_hot[lane] = {{(DMEM_SUBBANKS - 1){1'b0}}, 1'b1} << req.lane_word[lane][SB_W-1:0];
        for (int unsigned other = 0; other < NUM_LANES; other++) begin
          entry.lane_same[lane][other] = req.lane_en[lane] && req.lane_en[other]
              && (req.lane_word[lane] == req.lane_word[other]);
          entry.lane_prior[lane][other] = (other < lane)
              && (req.lane_word[lane][SB_W-1:0] == req.lane_word[other][SB_W-1:0]);
        end
      end
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        lane_leader[lane] = req.lane_en[lane];
        for (int unsigned other = 0; other < lane; other++) begin
          if (entry.lane_same[lane][other]) begin
            lane_leader[lane] = 1'b0;
          end
        end
        if (req.write) begin
          entry.lane_pend[lane] = req.lane_en[lane] && (|entry.words[lane].be);
        end else begin
          entry.lane_pend[lane] = lane_leader[lane];
        end
      end
    end else begin
      entry.meta.rsp_mask = req.write ? '0 : block_strb;
      entry.words = block_words;
      entry.block_pend = block_pend;
    end
  end

endmodule

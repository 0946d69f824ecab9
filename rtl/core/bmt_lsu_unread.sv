// Store against unread engine sources

module bmt_lsu_unread
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
#(
  parameter int unsigned NUM_RANGES = DMA_TAGS
) (
  // Head of the load-store queue; the rest of the entry is not compared
  /* verilator lint_off UNUSEDSIGNAL */
  input lsu_entry_t head,
  /* verilator lint_on UNUSEDSIGNAL */

  input engine_range_t [NUM_RANGES-1:0] unread,

  output logic unread_hit
);

  logic [NUM_RANGES-1:0]                 older;
  logic [NUM_RANGES-1:0]                 block_hit;
  logic [NUM_RANGES-1:0][ NUM_LANES-1:0] lane_hit;
  logic [ NUM_LANES-1:0][LSU_SPAN_W-1:0] word_lo;
  logic [ NUM_LANES-1:0][LSU_SPAN_W-1:0] word_hi;

  // Span the one or two words of each lane
  for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane
    assign word_lo[i] = {1'b0, head.lane_word[i], 2'b00};
    assign word_hi[i] = word_lo[i] + (head.field.lane_next[i] ? LSU_SPAN_W'(8) : LSU_SPAN_W'(4));
  end

  // Compare the head against every range of an older command
  for (genvar r = 0; r < NUM_RANGES; r++) begin : g_range
    logic [LSU_SPAN_W-1:0] range_lo;

    assign range_lo = {1'b0, unread[r].lo};
    assign older[r] = unread[r].valid && seq_older(unread[r].seq, head.seq);
    assign block_hit[r] = (head.span_lo < unread[r].hi) && (range_lo < head.span_hi);

    for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane_hit
      assign lane_hit[r][i] = head.lane_en[i] && (word_lo[i] < unread[r].hi) && (range_lo < word_hi[i]);
    end
  end

  // Only a store waits
  always_comb begin
    unread_hit = 1'b0;
    for (int r = 0; r < NUM_RANGES; r++) begin
      if (older[r]) begin
        unread_hit |= (head.kind == LDM_LANES) ? (lane_hit[r] != '0) : block_hit[r];
      end
    end
    unread_hit &= head.write;
  end

endmodule

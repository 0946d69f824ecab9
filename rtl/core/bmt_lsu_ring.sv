// Queue entry against unwritten ring bytes

module bmt_lsu_ring
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  // Queue entry; only its address, lanes and ring bytes are compared
  /* verilator lint_off UNUSEDSIGNAL */
  input lsu_entry_t  entry,
  input ring_state_t ring,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic ring_hit,
  output logic ring_touch
);

  localparam int unsigned ADDR_BITS = $clog2(DMEM_BYTES);
  localparam int unsigned RING_BITS = ADDR_BITS - 1;

  logic [RING_BITS-1:0] ring_write_off;
  logic [RING_BITS-1:0] ring_free_off;
  logic                 ring_none;
  logic [RING_BITS-1:0] ring_length;
  logic [RING_BITS-1:0] ring_rel_write;
  logic [RING_BITS-1:0] ring_rel_free;
  logic [   VBYTES-1:0] ring_from_write;
  logic [   VBYTES-1:0] ring_below_free;
  logic [   VBYTES-1:0] ring_region;
  logic                 ring_start_inside;
  logic                 ring_block_hit;
  logic [NUM_LANES-1:0] ring_lane_hit;
  logic [NUM_LANES-1:0] ring_lane_touch;

  // Unwritten ring bytes, measured in ring offsets from the write pointer
  assign ring_write_off = ring.wr_ptr[RING_BITS-1:0];
  assign ring_free_off = ring.free_end[RING_BITS-1:0];
  assign ring_none = !ring.active || (ring_write_off == ring_free_off);
  assign ring_length = ring_free_off - ring_write_off;

  // Compare the access start with the pointers directly rather than after the
  // subtractions below, to keep the selection off the adder path.
  assign ring_start_inside = (ring_write_off < ring_free_off)
                           ? ((entry.addr[RING_BITS-1:0] > ring_write_off)
                              && (entry.addr[RING_BITS-1:0] <= ring_free_off))
                           : ((entry.addr[RING_BITS-1:0] > ring_write_off)
                              || (entry.addr[RING_BITS-1:0] <= ring_free_off));

  // Place the region relative to a block access. The region starts at
  // ring_rel_write and ends before ring_rel_free, and wraps through byte 0
  // when the access starts inside it.
  assign ring_rel_write = ring_write_off - entry.addr[RING_BITS-1:0];
  assign ring_rel_free = ring_free_off - entry.addr[RING_BITS-1:0];
  assign ring_from_write = (ring_rel_write < RING_BITS'(VBYTES))
                         ? {VBYTES{1'b1}} << ring_rel_write[LSU_BYTE_IDX_W-1:0] : '0;
  assign ring_below_free = (ring_rel_free < RING_BITS'(VBYTES))
                         ? ~({VBYTES{1'b1}} << ring_rel_free[LSU_BYTE_IDX_W-1:0]) : '1;
  assign ring_region = ring_start_inside ? (ring_from_write | ring_below_free)
                                       : (ring_from_write & ring_below_free);
  assign ring_block_hit = |(entry.ring_strb & ring_region);

  // A lane is hit when the region covers its first byte or starts in its
  // word, or in its next word when a field reaches there. A field whose first
  // word is the last one below the ring reaches only the ring's first word, so
  // that word alone is checked.
  for (genvar i = 0; i < NUM_LANES; i++) begin : g_ring_lane
    logic                 below_ring;
    logic                 lane_pair;
    logic [RING_BITS-3:0] ring_word;
    logic [RING_BITS-1:0] word_rel;
    logic                 lane_ring;
    logic                 start_inside;

    assign below_ring = !entry.lane_word[i][RING_BITS-2]
                      && (entry.field.lane_next[i] && (&entry.lane_word[i][RING_BITS-3:0]));
    assign lane_pair = entry.field.lane_next[i] && !below_ring;
    assign ring_word = below_ring ? '0 : entry.lane_word[i][RING_BITS-3:0];
    assign word_rel = {ring_word, 2'b00} - ring_write_off;
    assign lane_ring = entry.lane_word[i][RING_BITS-2] || below_ring;
    assign start_inside = lane_pair
                        ? ((&word_rel[RING_BITS-1:3]) && (word_rel[2:0] != 3'b000))
                        : ((&word_rel[RING_BITS-1:2]) && (word_rel[1:0] != 2'b00));
    assign ring_lane_touch[i] = entry.lane_en[i] && lane_ring;
    assign ring_lane_hit[i] = ring_lane_touch[i] && ((word_rel < ring_length) || start_inside);
  end

  assign ring_hit = !ring_none && ((entry.kind == LDM_LANES) ? (ring_lane_hit != '0) : ring_block_hit);

  // Any ring byte at all, whatever the pointers
  assign ring_touch = (|entry.ring_strb) || ((entry.kind == LDM_LANES) && (ring_lane_touch != '0));

endmodule

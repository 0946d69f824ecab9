// Load-store address generation and fault checks

module bmt_lsu_agen
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input lsu_uop_t            uop_ex1,
  input logic     [VLEN-1:0] vs_ex1,
  input logic     [VLEN-1:0] vb_ex1,

  output fault_t     fault_ex1,
  output logic       access_ex1,
  output logic       store_ex1,
  output logic       enqueue_ex1,
  output lsu_entry_t entry_ex1
);

  localparam int unsigned ADDR_BITS = $clog2(DMEM_BYTES);
  localparam int unsigned HIGH_W = XLEN - ADDR_BITS;

  logic                                         scalar_load;
  logic                                         scalar_store;
  logic                                         scalar_op;
  logic                                         block_vector;
  logic                                         lane_vector;
  logic                                         field_op;
  logic                                         lane_op;
  logic                                         load_op;
  logic                                         write_op;
  logic                                         size_half;
  logic                                         size_word;

  logic [   DMEM_ADDR_W-1:0]                    block_addr;
  logic [       ADDR_BITS:0]                    block_low;
  logic                                         block_high_zero;
  logic                                         block_high_ones;
  logic                                         block_near_top;
  logic [        VBYTES-1:0]                    byte_carry;
  logic [        VBYTES-1:0]                    byte_in_range;
  logic [        VBYTES-1:0]                    vector_bytes;
  logic [        VBYTES-1:0]                    scalar_bytes;
  logic [        VBYTES-1:0]                    block_strb;

  logic [     NUM_LANES-1:0][      ADDR_BITS:0] lane_low;
  logic [     NUM_LANES-1:0]                    lane_high_zero;
  logic [     NUM_LANES-1:0]                    lane_active;
  logic [     NUM_LANES-1:0]                    lane_misaligned;
  logic [     NUM_LANES-1:0][  DMEM_WORD_W-1:0] lane_word;
  logic [        VBYTES-1:0]                    lane_strb;
  logic [     NUM_LANES-1:0]                    lane_past_top;

  // Field position, width and the lane's bit span in network order
  logic [               2:0]                    field_bit;
  logic [               3:0]                    field_byte;
  logic [ FIELD_WIDTH_W-1:0]                    field_width;
  logic [               2:0]                    field_last_byte;
  logic [          XLEN-1:0]                    lane_base;
  logic [     NUM_LANES-1:0][              6:0] lane_bit_end;
  logic [     NUM_LANES-1:0]                    lane_next;
  logic [     NUM_LANES-1:0][FIELD_SHIFT_W-1:0] lane_shift;

  logic                                         misaligned;
  logic                                         out_of_range;
  logic                                         no_bytes;

  logic [LSU_BYTE_IDX_W-1:0]                    first_byte;
  logic [LSU_BYTE_IDX_W-1:0]                    last_byte;
  logic [   DMEM_ADDR_W-1:0]                    span_start;
  logic [  LSU_BYTE_IDX_W:0]                    span_len;
  logic [        VBYTES-1:0]                    ring_bytes;

  // Decode
  assign scalar_load = uop_ex1.op inside {OP1_LB, OP1_LBU, OP1_LH, OP1_LHU, OP1_LW};
  assign scalar_store = uop_ex1.op inside {OP1_SB, OP1_SH, OP1_SW};
  assign scalar_op = scalar_load | scalar_store;
  assign block_vector = uop_ex1.op inside {OP1_VLD, OP1_VST};
  assign lane_vector = uop_ex1.op inside {OP1_VLDG, OP1_VSTS};
  assign field_op = uop_ex1.op inside {OP1_VXTR, OP1_VINS};
  assign lane_op = lane_vector | field_op;
  assign load_op = scalar_load | (uop_ex1.op inside {OP1_VLD, OP1_VLDG, OP1_VXTR});
  assign write_op = scalar_store | (uop_ex1.op inside {OP1_VST, OP1_VSTS, OP1_VINS});
  assign size_half = uop_ex1.op inside {OP1_LH, OP1_LHU, OP1_SH};
  assign size_word = uop_ex1.op inside {OP1_LW, OP1_SW};

  // Block address and its range bits
  assign block_addr = uop_ex1.base[DMEM_ADDR_W-1:0] + uop_ex1.offset[DMEM_ADDR_W-1:0];
  assign block_low = {1'b0, uop_ex1.base[ADDR_BITS-1:0]} + {1'b0, uop_ex1.offset[ADDR_BITS-1:0]};
  assign block_high_zero = lsu_sum_matches(
      uop_ex1.base >> ADDR_BITS, uop_ex1.offset >> ADDR_BITS, block_low[ADDR_BITS], '0, HIGH_W
  );
  assign block_high_ones = lsu_sum_matches(
      uop_ex1.base >> ADDR_BITS, uop_ex1.offset >> ADDR_BITS, block_low[ADDR_BITS], '1, HIGH_W
  );
  assign block_near_top = &block_low[ADDR_BITS-1:LSU_BYTE_IDX_W];

  // Mark bytes whose address carries past the top of data memory. Such a byte
  // is in range only when the address wrapped at 2**32 to the bottom.
  always_comb begin
    for (int j = 0; j < VBYTES; j++) begin
      byte_carry[j] = block_near_top
                    && ({1'b0, block_low[LSU_BYTE_IDX_W-1:0]} >= (LSU_BYTE_IDX_W + 1)'(VBYTES - j))
                    && (j != 0);
      byte_in_range[j] = byte_carry[j] ? block_high_ones : block_high_zero;
    end
  end

  // Active bytes of block accesses
  always_comb begin
    for (int j = 0; j < VBYTES; j++) begin
      vector_bytes[j] = uop_ex1.mask[j] & uop_ex1.exec[j/4];
    end
  end

  always_comb begin
    scalar_bytes = VBYTES'(1);
    if (size_half) begin
      scalar_bytes = VBYTES'(3);
    end
    if (size_word) begin
      scalar_bytes = VBYTES'(15);
    end
  end

  always_comb begin
    block_strb = '0;
    if (block_vector) begin
      block_strb = vector_bytes;
    end else if (scalar_op) begin
      block_strb = scalar_bytes;
    end
  end

  // Field position and width, carried in the offset of the uop
  assign field_bit = uop_ex1.offset[2:0];
  assign field_byte = uop_ex1.offset[6:3];
  assign field_width = uop_ex1.offset[12:7];
  assign field_last_byte = 3'((7'(field_bit) + 7'(field_width) - 7'd1) >> 3);

  // A field lane starts at its register value plus the byte part of the position
  assign lane_base = field_op ? XLEN'(field_byte) : uop_ex1.base;

  // Lane addresses
  for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane
    logic [XLEN-1:0] index;

    assign index = vb_ex1[i*LANE_W+:LANE_W];
    assign lane_low[i] = {1'b0, lane_base[ADDR_BITS-1:0]} + {1'b0, index[ADDR_BITS-1:0]};
    assign lane_high_zero[i] = lsu_sum_matches(
        lane_base >> ADDR_BITS, index >> ADDR_BITS, lane_low[i][ADDR_BITS], '0, HIGH_W
    );
    assign lane_active[i] = lane_op & uop_ex1.mask[4*i] & uop_ex1.exec[i];
    assign lane_misaligned[i] = lane_vector && (lane_low[i][1:0] != 2'b00);
    assign lane_word[i] = DMEM_WORD_W'(lane_low[i][ADDR_BITS-1:2]);
    assign lane_strb[4*i+:4] = {4{lane_active[i]}};

    // Mark a field whose last byte lies past the top of data memory
    assign lane_past_top[i] = field_op && (&lane_low[i][ADDR_BITS-1:3])
                            && ((4'(lane_low[i][2:0]) + 4'(field_last_byte)) > 4'd7);

    // Place the field in the lane's two words, as a right shift of the pair
    assign lane_bit_end[i] = 7'({lane_low[i][1:0], field_bit}) + 7'(field_width);
    assign lane_next[i] = lane_active[i] && (lane_bit_end[i] > 7'(LANE_W));
    assign lane_shift[i] = FIELD_SHIFT_W'(7'(2 * LANE_W) - lane_bit_end[i]);
  end

  // Faults, alignment ahead of range
  always_comb begin
    misaligned   = 1'b0;
    out_of_range = 1'b0;
    if (scalar_op) begin
      misaligned   = (size_half & block_low[0]) | (size_word & (block_low[1:0] != 2'b00));
      out_of_range = !block_high_zero;
    end else if (block_vector) begin
      out_of_range = |(block_strb & ~byte_in_range);
    end else if (lane_op) begin
      misaligned   = |(lane_active & lane_misaligned);
      out_of_range = |(lane_active & (~lane_high_zero | lane_past_top));
    end
  end

  assign fault_ex1.valid = uop_ex1.valid & (misaligned | out_of_range);
  assign fault_ex1.cause = misaligned ? FAULT_MISALIGNED : FAULT_RANGE;

  // Span of the active bytes of a block access
  always_comb begin
    first_byte = '0;
    for (int j = VBYTES - 1; j >= 0; j--) begin
      if (block_strb[j]) begin
        first_byte = LSU_BYTE_IDX_W'(j);
      end
    end
  end

  always_comb begin
    last_byte = '0;
    for (int j = 0; j < VBYTES; j++) begin
      if (block_strb[j]) begin
        last_byte = LSU_BYTE_IDX_W'(j);
      end
    end
  end

  assign span_start = block_addr + DMEM_ADDR_W'(first_byte);
  assign span_len = {1'b0, last_byte} - {1'b0, first_byte} + (LSU_BYTE_IDX_W + 1)'(1);

  // Bytes of a block access that fall in the ring
  assign ring_bytes = lsu_bytes_within(
      {1'b0, block_addr}, LSU_SPAN_W'(DMEM_BYTES / 2), LSU_SPAN_W'(DMEM_BYTES)
  );

  // Queue entry
  assign no_bytes = lane_op ? (lane_active == '0) : (block_strb == '0);
  assign access_ex1 = uop_ex1.valid & (scalar_op | block_vector | lane_op);
  assign store_ex1 = uop_ex1.valid & write_op;
  assign enqueue_ex1 = access_ex1 & (load_op | !no_bytes);

  always_comb begin
    entry_ex1 = '0;
    entry_ex1.kind = lane_op ? LDM_LANES : LDM_BLOCK;
    entry_ex1.write = write_op;
    entry_ex1.load = load_op;
    entry_ex1.scalar = scalar_op;
    entry_ex1.empty = no_bytes;
    entry_ex1.op = uop_ex1.op;
    entry_ex1.dst = uop_ex1.dst;
    entry_ex1.seq = uop_ex1.seq;
    entry_ex1.addr = block_addr;
    entry_ex1.span_lo = {1'b0, span_start};
    entry_ex1.span_hi = {1'b0, span_start} + LSU_SPAN_W'(span_len);
    entry_ex1.lane_en = lane_active;
    entry_ex1.lane_word = lane_word;
    entry_ex1.strb = lane_op ? lane_strb : block_strb;
    entry_ex1.field.valid = field_op;
    entry_ex1.field.width = field_width;
    entry_ex1.field.lane_next = lane_next;
    entry_ex1.field.lane_shift = lane_shift;
    entry_ex1.ring_strb = block_strb & ring_bytes;
    entry_ex1.wdata = scalar_op ? VLEN'(uop_ex1.store_data) : vs_ex1;
  end

endmodule

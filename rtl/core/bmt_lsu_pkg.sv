// Load-store unit types

package bmt_lsu_pkg;

  import bmt_pkg::*;

  // Request queue and tags
  localparam int unsigned LSU_QUEUE_DEPTH = 4;
  localparam int unsigned LSU_QUEUE_PTR_W = $clog2(LSU_QUEUE_DEPTH);
  localparam int unsigned LSU_QUEUE_CNT_W = LSU_QUEUE_PTR_W + 1;
  localparam int unsigned LSU_NUM_TAGS = 2 ** LDM_TAG_W;
  localparam int unsigned LSU_STORE_CNT_W = $clog2(LSU_QUEUE_DEPTH + LSU_NUM_TAGS + 1);

  // Packet queue commands waiting for the port
  localparam int unsigned LSU_PKTQ_DEPTH = 4;
  localparam int unsigned LSU_PKTQ_PTR_W = $clog2(LSU_PKTQ_DEPTH);
  localparam int unsigned LSU_PKTQ_CNT_W = LSU_PKTQ_PTR_W + 1;

  typedef struct packed {
    pktq_op_e                         op;
    logic                             high;
    logic [SEQ_W-1:0]                 seq;
    logic [4:0]                       dst;
    logic [NUM_LANES-1:0]             lane_en;
    logic [NUM_LANES-1:0][LANE_W-1:0] word_a;
    logic [NUM_LANES-1:0][LANE_W-1:0] word_b;
  } lsu_pktq_t;

  // Byte spans, wide enough for an end address at the top of data memory
  localparam int unsigned LSU_SPAN_W = DMEM_ADDR_W + 1;
  localparam int unsigned LSU_BYTE_IDX_W = $clog2(VBYTES);

  // Committed access waiting for the data memory
  typedef struct packed {
    ldm_kind_e                             kind;
    logic                                  write;
    logic                                  load;
    logic                                  scalar;
    logic                                  empty;
    op1_e                                  op;
    logic [4:0]                            dst;
    logic [SEQ_W-1:0]                      seq;
    logic [DMEM_ADDR_W-1:0]                addr;
    logic [LSU_SPAN_W-1:0]                 span_lo;
    logic [LSU_SPAN_W-1:0]                 span_hi;
    logic [NUM_LANES-1:0]                  lane_en;
    logic [NUM_LANES-1:0][DMEM_WORD_W-1:0] lane_word;
    ldm_field_t                            field;
    logic [VBYTES-1:0]                     strb;
    logic [VBYTES-1:0]                     ring_strb;
    logic [VLEN-1:0]                       wdata;
  } lsu_entry_t;

  // Write-back record kept per outstanding tag
  typedef struct packed {
    logic              write;
    logic              load;
    logic              scalar;
    op1_e              op;
    logic [4:0]        dst;
    logic [VBYTES-1:0] byte_en;
  } lsu_tag_info_t;

  // Test a + b + cin == k over the low width bits with no carry chain.
  // The carry that each bit needs is known from a, b and k, so every bit is
  // checked on its own and the late cin only enters the final AND.
  function automatic logic lsu_sum_matches(input logic [XLEN-1:0] a, input logic [XLEN-1:0] b,
                                           input logic cin, input logic [XLEN-1:0] k,
                                           input int unsigned width);
    logic [XLEN-1:0] carry_need;
    logic [XLEN-1:0] carry_make;
    logic [XLEN-1:0] care;
    carry_need = a ^ b ^ k;
    carry_make = (a & b) | ((a | b) & carry_need);
    care = (width >= XLEN) ? '1 : ~({XLEN{1'b1}} << width);
    return (carry_need[0] == cin)
        && ((((carry_make << 1) ^ carry_need) & care & {{(XLEN - 1){1'b1}}, 1'b0}) == '0);
  endfunction

  // Byte count from the start of an access, limited to the access
  function automatic logic [LSU_BYTE_IDX_W:0] lsu_clamp_bytes(
      input logic [LSU_SPAN_W-1:0] start, input logic [LSU_SPAN_W-1:0] edge_addr);
    logic signed [LSU_SPAN_W+1:0] rel;
    rel = $signed({2'b00, edge_addr}) - $signed({2'b00, start});
    if (rel < 0) begin
      return '0;
    end
    if (rel > (LSU_SPAN_W + 2)'(VBYTES)) begin
      return (LSU_BYTE_IDX_W + 1)'(VBYTES);
    end
    return rel[LSU_BYTE_IDX_W:0];
  endfunction

  // Bytes j of a 64-byte access at start that fall in [lo, hi)
  function automatic logic [VBYTES-1:0] lsu_bytes_within(input logic [LSU_SPAN_W-1:0] start,
                                                         input logic [LSU_SPAN_W-1:0] lo,
                                                         input logic [LSU_SPAN_W-1:0] hi);
    return ({VBYTES{1'b1}} <<
            lsu_clamp_bytes(start, lo)) & ~({VBYTES{1'b1}} << lsu_clamp_bytes(start, hi));
  endfunction

endpackage

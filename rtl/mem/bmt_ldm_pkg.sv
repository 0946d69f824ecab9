// Data memory arbiter types

package bmt_ldm_pkg;
  import bmt_pkg::*;

  // Sub-banks and words
  localparam int unsigned SB_W = $clog2(DMEM_SUBBANKS);
  localparam int unsigned WORD_BYTES = LANE_W / 8;
  localparam int unsigned ROW_MAX_W = DMEM_WORD_W - SB_W;
  localparam int unsigned BLOCK_WORDS = VBYTES / WORD_BYTES + 1;

  // Window slots, in requester order. The CRC, egress and two DMA ports have
  // three because a slot turns over in two cycles, and a third keeps their
  // streams going while one block waits a cycle for a sub-bank.
  localparam int unsigned WINDOW_SLOTS = 16;
  localparam int unsigned WINDOW_SLOT_W = $clog2(WINDOW_SLOTS);
  localparam int unsigned LANE_SLOTS = 3;
  localparam int unsigned REQ_FIRST_SLOT[LDM_NUM_REQ] = '{0, 3, 6, 9, 12, 13};
  localparam int unsigned REQ_NUM_SLOTS[LDM_NUM_REQ] = '{3, 3, 3, 3, 1, 3};

  // Word accesses of a lane request: access k < 16 is the first word of lane
  // k, and access 16 + k is the second word of a field lane k.
  localparam int unsigned LANE_ACCESSES = 2 * NUM_LANES;

  // Decoded request, as it enters a window slot
  typedef struct packed {
    logic                                    write;
    ldm_kind_e                               kind;
    logic                                    field;
    logic [FIELD_WIDTH_W-1:0]                width;
    logic [NUM_LANES-1:0][FIELD_SHIFT_W-1:0] shift;
    logic [LDM_TAG_W-1:0]                    tag;
    logic [SB_W-1:0]      rotate;
    logic [1:0]           offset;
    logic [VBYTES-1:0]    rsp_mask;
  } ldm_meta_t;

  // One word access, by sub-bank for a block and by access for lanes
  typedef struct packed {
    logic [ROW_MAX_W-1:0]  row;
    logic [WORD_BYTES-1:0] be;
    logic [LANE_W-1:0]     wdata;
  } ldm_word_t;

  typedef struct packed {
    ldm_meta_t                               meta;
    logic [DMEM_SUBBANKS-1:0]                block_pend;
    ldm_word_t [DMEM_SUBBANKS-1:0]           words;
    logic [LANE_ACCESSES-1:0]                    lane_pend;
    logic [LANE_ACCESSES-1:0]                    lane_merge;
    logic [LANE_ACCESSES-1:0][LANE_W-1:0]        merge_bits;
    logic [LANE_ACCESSES-1:0][SB_W-1:0]          lane_sb;
    logic [LANE_ACCESSES-1:0][DMEM_SUBBANKS-1:0] lane_hot;
    logic [LANE_ACCESSES-1:0][LANE_ACCESSES-1:0] lane_prior;
    logic [LANE_ACCESSES-1:0][LANE_ACCESSES-1:0] lane_same;
    logic [LANE_ACCESSES-1:0]                    lane_first;
    logic [DMEM_SUBBANKS-1:0]                    lane_cand;
  } ldm_entry_t;

  // Requesters that send write data. A window slot of any other requester
  // keeps no write data and serves every request as a read.
  localparam bit REQ_WRITES[LDM_NUM_REQ] = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

  // Position of a lane access in lane order: lane k's first word, then its second
  function automatic int unsigned lane_order(input int unsigned access,
                                             input int unsigned lanes = NUM_LANES);
    return (access < lanes) ? 2 * access : 2 * (access - lanes) + 1;
  endfunction

  // Bit of an access pair in a triangle indexed by the later access in lane
  // order. The prior and same-word matrices of a lane request are stored this way,
  // because the first is zero at and above the diagonal and the second is symmetric.
  function automatic int unsigned pair_bit(input int unsigned access, input int unsigned other,
                                           input int unsigned lanes = NUM_LANES);
    int unsigned first;
    int unsigned second;
    int unsigned later;
    int unsigned earlier;
    first = lane_order(access, lanes);
    second = lane_order(other, lanes);
    later = (first > second) ? first : second;
    earlier = (first > second) ? second : first;
    return ((later * (later - 1)) >> 1) + earlier;
  endfunction

  // Block slot of a requester other than the load-store unit; the row of every sub-bank follows
  // from the first row and the rotation
  typedef struct packed {
    logic                 write;
    logic [LDM_TAG_W-1:0] tag;
    logic [SB_W-1:0]      rotate;
    logic [1:0]           offset;
    logic [VBYTES-1:0]    rsp_mask;
    logic [ROW_MAX_W-1:0] row;
  } ldm_block_slot_t;

  // Write data of a block slot in one sub-bank
  typedef struct packed {
    logic [WORD_BYTES-1:0] be;
    logic [LANE_W-1:0]     wdata;
  } ldm_block_data_t;

  // Registered grant of one sub-bank. A lane access names the word of its
  // slot by access index, a block access the slot's word of the sub-bank.
  localparam int unsigned ACCESS_W = $clog2(LANE_ACCESSES);

  typedef struct packed {
    logic                     en;
    logic                     ingress;
    logic                     lane;
    logic                     merge_read;
    logic                     merge_write;
    logic [WINDOW_SLOT_W-1:0] slot;
    logic [ACCESS_W-1:0]      access;
  } ldm_grant_t;

  // Access presented to one sub-bank
  typedef struct packed {
    logic                  en;
    logic                  we;
    logic [ROW_MAX_W-1:0]  row;
    logic [WORD_BYTES-1:0] be;
    logic [LANE_W-1:0]     wdata;
  } ldm_sb_req_t;

  // Put word k of a block in sub-bank (first word + k) mod 32, in the row that holds it
  function automatic ldm_word_t [DMEM_SUBBANKS-1:0] place_words(
      input logic [BLOCK_WORDS*LANE_W-1:0] data, input logic [BLOCK_WORDS*WORD_BYTES-1:0] strb,
      input logic [DMEM_WORD_W-1:0] first_word);
    ldm_word_t [DMEM_SUBBANKS-1:0] result;
    ldm_word_t [DMEM_SUBBANKS-1:0] stage;
    logic      [    ROW_MAX_W-1:0] row;
    result = '0;
    for (int unsigned word = 0; word < BLOCK_WORDS; word++) begin
      result[word].be = strb[word*WORD_BYTES+:WORD_BYTES];
      result[word].wdata = data[word*LANE_W+:LANE_W];
    end
    for (int unsigned level = 0; level < SB_W; level++) begin
      stage = result;
      if (first_word[level]) begin
        for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
          result[sb] = stage[(sb+DMEM_SUBBANKS-(1<<level))%DMEM_SUBBANKS];
        end
      end
    end
    row = first_word[DMEM_WORD_W-1:SB_W];
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      result[sb].row = (SB_W'(sb) < first_word[SB_W-1:0]) ? row + ROW_MAX_W'(1) : row;
    end
    return result;
  endfunction

  // Reverse the bytes of a word, between memory order and network order
  function automatic logic [LANE_W-1:0] swap_bytes(input logic [LANE_W-1:0] word);
    logic [LANE_W-1:0] result;
    for (int unsigned index = 0; index < WORD_BYTES; index++) begin
      result[8*index+:8] = word[8*(WORD_BYTES-1-index)+:8];
    end
    return result;
  endfunction

  // Move word (k + amount) mod 32 to position k
  function automatic logic [DMEM_SUBBANKS-1:0][LANE_W-1:0] rotate_data_down(
      input logic [DMEM_SUBBANKS-1:0][LANE_W-1:0] words, input logic [SB_W-1:0] amount);
    logic [DMEM_SUBBANKS-1:0][LANE_W-1:0] result;
    logic [DMEM_SUBBANKS-1:0][LANE_W-1:0] stage;
    result = words;
    for (int unsigned level = 0; level < SB_W; level++) begin
      stage = result;
      if (amount[level]) begin
        for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
          result[sb] = stage[(sb+(1<<level))%DMEM_SUBBANKS];
        end
      end
    end
    return result;
  endfunction

endpackage

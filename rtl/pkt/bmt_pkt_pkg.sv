// Packet port types

package bmt_pkt_pkg;
  import bmt_pkg::*;

  // Frames and beats
  localparam int unsigned PKT_FID_W = 8;
  localparam int unsigned PKT_LEN_W = 14;
  localparam int unsigned PKT_CNT_W = 7;
  localparam int unsigned PKT_BEAT_BYTES = STREAM_KEEP_W;
  localparam int unsigned PKT_FRAME_MAX = 9216;
  localparam int unsigned PKT_FRAME_BEATS = PKT_FRAME_MAX / PKT_BEAT_BYTES;
  localparam int unsigned PKT_BEAT_IDX_W = 8;
  localparam int unsigned PKT_FCS_BYTES = 4;
  localparam int unsigned PKT_SLOT_BYTES = 128;

  // Queue depths
  localparam int unsigned PKT_RXQ_DEPTH = 64;
  localparam int unsigned PKT_RXQ_IDX_W = 6;
  localparam int unsigned PKT_TXQ_DEPTH = 32;
  localparam int unsigned PKT_TXQ_IDX_W = 5;
  localparam int unsigned PKT_CHUNKS = 8;
  localparam int unsigned PKT_CHUNK_IDX_W = 3;
  localparam int unsigned PKT_RELEASES = 4;
  localparam int unsigned PKT_RELEASE_IDX_W = 2;

  // CRC-32 of the FCS, reflected register form
  localparam logic [31:0] PKT_CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] PKT_CRC_RESIDUE = 32'hDEBB_20E3;

  // Descriptor word fields
  localparam int unsigned PKT_W_ADDR_LSB = 0;
  localparam int unsigned PKT_W_FID_LSB = 18;
  localparam int unsigned PKT_W_VALID = 31;
  localparam int unsigned PKT_W_DONE = 31;
  localparam int unsigned PKT_W_FCS_BAD = 14;
  localparam int unsigned PKT_W_UPSTREAM = 15;
  localparam int unsigned PKT_W_TRUNC = 16;
  localparam int unsigned PKT_W_KIND_LSB = 26;
  localparam int unsigned PKT_W_FCS = 28;
  localparam int unsigned PKT_W_RELEASE = 29;
  localparam int unsigned PKT_W_META = 30;
  localparam int unsigned PKT_W_SEG2 = 31;
  localparam int unsigned PKT_W_SEG2_FIRST = 14;
  localparam int unsigned PKT_W_SEG_LEN_LSB = 18;

  // End of the ring segment of a tx descriptor
  typedef enum logic [1:0] {
    SEG_END_LENGTH = 2'd0,
    SEG_END_LESS_FCS = 2'd1,
    SEG_END_FRAME = 2'd2,
    SEG_END_NONE = 2'd3
  } seg_end_e;

  typedef struct packed {
    logic fcs_bad;
    logic upstream;
    logic truncated;
  } pkt_status_t;

  // Frame record of the rx queue
  typedef struct packed {
    logic [DMEM_ADDR_W-1:0] start;
    logic                   done;
    logic [PKT_LEN_W-1:0]   length;
    pkt_status_t            status;
  } rx_frame_t;

  // Frame allocation at the first beat, and completion at tlast
  typedef struct packed {
    logic                   valid;
    logic [PKT_FID_W-1:0]   fid;
    logic [DMEM_ADDR_W-1:0] start;
    logic [63:0]            meta;
  } rx_alloc_t;

  typedef struct packed {
    logic                 valid;
    logic [PKT_FID_W-1:0] fid;
    logic [PKT_LEN_W-1:0] length;
    pkt_status_t          status;
  } rx_finish_t;

  // Progress of the frame that ingress is writing
  typedef struct packed {
    logic                 open;
    logic [PKT_FID_W-1:0] fid;
    logic [DMEM_ADDR_W:0] wr_end;
  } rx_progress_t;

  // Lookup of one frame for egress and release
  typedef struct packed {
    logic        present;
    rx_frame_t   frame;
    logic [63:0] meta;
  } rx_lookup_t;

  // tx descriptor as queued
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [PKT_FID_W-1:0]   fid;
    logic [DMEM_ADDR_W-1:0] seg1_addr;
    seg_end_e               seg1_end;
    logic [PKT_LEN_W-1:0]   seg1_len;
    logic                   fcs;
    logic                   release_ring;
    logic                   seg2;
    logic                   seg2_first;
    logic [DMEM_ADDR_W-1:0] seg2_addr;
    logic [PKT_LEN_W-1:0]   seg2_len;
    logic                   meta_staged;
    logic [63:0]            meta;
  } tx_desc_t;

  // Ring releases for the job DMA: the oldest release still queued with the
  // egress frames queued through its descriptor, and each release that takes
  typedef struct packed {
    logic                 pending;
    logic [PKT_FID_W-1:0] pending_frames;
    logic                 take;
    logic [PKT_FID_W-1:0] fid;
  } pkt_release_t;

  // Read chunk on its way to the assembler
  typedef struct packed {
    logic                 need_data;
    logic [PKT_CNT_W-1:0] count;
    logic                 first;
    logic                 last;
    logic                 bad;
    logic                 fcs;
    logic [63:0]          meta;
    logic [LDM_TAG_W-1:0] tag;
  } chunk_info_t;

  // Beat between the assembler stages
  typedef struct packed {
    logic [STREAM_DATA_W-1:0] data;
    logic [PKT_CNT_W-1:0]     count;
    logic                     first;
    logic                     last;
    logic                     bad;
    logic                     fcs;
    logic [63:0]              meta;
  } egr_beat_t;

  // Outgoing stream beat
  typedef struct packed {
    logic [STREAM_DATA_W-1:0] data;
    logic [STREAM_KEEP_W-1:0] keep;
    logic                     last;
    logic [STREAM_USER_W-1:0] user;
  } stream_beat_t;

  // Placement skew of frame k: 64 x ((k / 8) mod 2) + 8 x (k mod 8)
  function automatic logic [6:0] pkt_skew(input logic [3:0] fid);
    return {fid, 3'b000};
  endfunction

  // Byte count of a contiguous tkeep
  function automatic logic [PKT_CNT_W-1:0] pkt_keep_count(input logic [STREAM_KEEP_W-1:0] keep);
    logic [PKT_CNT_W-1:0] count;
    count = '0;
    for (int unsigned b = 0; b < STREAM_KEEP_W; b++) begin
      if (keep[b]) begin
        count = PKT_CNT_W'(b + 1);
      end
    end
    return count;
  endfunction

  // Rank of each active lane among the active lanes below it, and the count
  localparam int unsigned PKT_RANK_W = $clog2(NUM_LANES) + 1;

  function automatic logic [NUM_LANES:0][PKT_RANK_W-1:0] pkt_lane_rank(
      input logic [NUM_LANES-1:0] lane_en);
    logic [NUM_LANES:0][PKT_RANK_W-1:0] rank;
    // Count each prefix on its own, which gives a tree per lane rather than one long chain
    for (int unsigned i = 0; i <= NUM_LANES; i++) begin
      logic [NUM_LANES-1:0] below;
      below   = lane_en & NUM_LANES'((17'(1) << i) - 1'b1);
      rank[i] = PKT_RANK_W'($countones(below));
    end
    return rank;
  endfunction

  // Contiguous byte mask of a count
  function automatic logic [STREAM_KEEP_W-1:0] pkt_count_mask(input logic [PKT_CNT_W-1:0] count);
    logic [STREAM_KEEP_W-1:0] mask;
    for (int unsigned b = 0; b < STREAM_KEEP_W; b++) begin
      mask[b] = PKT_CNT_W'(b) < count;
    end
    return mask;
  endfunction

endpackage

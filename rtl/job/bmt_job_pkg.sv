// Job DMA types

package bmt_job_pkg;

  import bmt_pkg::*;

  // Sizes
  localparam int unsigned JOB_SLOTS = 64;
  localparam int unsigned JOB_SLOT_W = 6;
  localparam int unsigned JOB_GEN_W = 2;
  localparam int unsigned JOB_FID_W = bmt_pkt_pkg::PKT_FID_W;
  localparam int unsigned JOB_IDX_W = 16;
  localparam int unsigned JOB_LEN_W = 14;
  localparam int unsigned JOB_SIZE_W = 4;
  localparam int unsigned JOB_PKT_MAX = 9216;
  localparam int unsigned JOB_BEAT_SHIFT = 6;
  localparam int unsigned JOB_BEAT_ADDR_W = MEM_ADDR_W - JOB_BEAT_SHIFT;
  localparam int unsigned JOB_BEATS_W = JOB_LEN_W - JOB_BEAT_SHIFT + 1;
  localparam int unsigned JOB_REG_IDX_W = 4;
  localparam int unsigned JOB_NUM_REGS = 16;

  // Buffer depths
  localparam int unsigned JOB_DESC_DEPTH = 32;
  localparam int unsigned JOB_PKT_DEPTH = 64;
  localparam int unsigned JOB_FRAME_DEPTH = 32;
  localparam int unsigned JOB_WDATA_DEPTH = 32;
  localparam int unsigned JOB_CPL_DEPTH = 32;
  localparam int unsigned JOB_AWQ_DEPTH = 8;
  localparam int unsigned JOB_BQ_DEPTH = 32;
  localparam int unsigned JOB_WORDER_DEPTH = 16;
  // A RAM FIFO holds one entry beyond its RAM in its head register, and the reads are
  // credited up to that
  localparam int unsigned JOB_DESC_ROOM = JOB_DESC_DEPTH + 1;
  localparam int unsigned JOB_PKT_ROOM = JOB_PKT_DEPTH + 1;
  localparam int unsigned JOB_DESC_CNT_W = $clog2(JOB_DESC_DEPTH) + 1;
  localparam int unsigned JOB_PKT_CNT_W = $clog2(JOB_PKT_DEPTH) + 1;
  localparam int unsigned JOB_CPL_CNT_W = $clog2(JOB_CPL_DEPTH) + 1;
  localparam int unsigned JOB_CPL_WRITES = 32;
  localparam int unsigned JOB_ORDER_DEPTH = 64;
  // A release that takes names a frame whose job is still in the frame-order queue, and
  // releases name rising frames, so one entry per queued job never overflows
  localparam int unsigned JOB_REL_DEPTH = JOB_ORDER_DEPTH;

  // Memory master IDs
  localparam logic [MEM_ID_W-1:0] JOB_ID_RESULT = MEM_ID_W'(40);
  localparam logic [MEM_ID_W-1:0] JOB_ID_CPL = MEM_ID_W'(41);
  localparam logic [MEM_ID_W-1:0] JOB_ID_DESC = MEM_ID_W'(42);
  localparam logic [MEM_ID_W-1:0] JOB_ID_PKT = MEM_ID_W'(43);
  localparam logic [MEM_ID_W-1:0] JOB_ID_FIRST = MEM_ID_W'(40);

  // Register index within the job block
  typedef enum logic [JOB_REG_IDX_W-1:0] {
    JREG_JQ_BASE    = 4'd0,
    JREG_JQ_SIZE    = 4'd1,
    JREG_JQ_PROD    = 4'd2,
    JREG_JQ_CONS    = 4'd3,
    JREG_CQ_BASE    = 4'd4,
    JREG_CQ_SIZE    = 4'd5,
    JREG_CQ_HEAD    = 4'd6,
    JREG_CQ_TAIL    = 4'd7,
    JREG_JOB_CTRL   = 4'd8,
    JREG_JOB_STATUS = 4'd9
  } job_reg_e;

  // Sticky bits of JOB_STATUS
  localparam int unsigned JST_DESC_ERROR = 0;
  localparam int unsigned JST_MALFORMED = 1;
  localparam int unsigned JST_READ_ERROR = 2;
  localparam int unsigned JST_WRITE_ERROR = 3;
  localparam int unsigned JST_CQ_FULL = 4;
  localparam int unsigned JST_CQ_WR_ERROR = 5;
  localparam int unsigned JST_STRAY = 6;
  localparam int unsigned JST_NUM = 7;
  localparam int unsigned JST_BUSY = 16;

  // Completion status bits
  localparam int unsigned CPL_DESC_ERROR = 0;
  localparam int unsigned CPL_MALFORMED = 1;
  localparam int unsigned CPL_READ_ERROR = 2;
  localparam int unsigned CPL_WRITE_ERROR = 3;
  localparam int unsigned CPL_OVERFLOW = 4;
  localparam int unsigned CPL_FLAGGED = 5;
  localparam int unsigned CPL_NO_RESULT = 6;
  localparam int unsigned CPL_STATUS_W = 8;

  // Frame metadata fields
  localparam int unsigned JOB_META_SLOT_LSB = 8;
  localparam int unsigned JOB_META_GEN_LSB = 14;
  localparam int unsigned JOB_META_KEEP_LSB = 16;

  // Descriptor as read, one per beat
  typedef struct packed {
    logic [MEM_ADDR_W-1:0]     pkt_addr;
    logic [MEM_ADDR_W-1:0]     res_addr;
    logic [JOB_LEN_W-1:0]      pkt_len;
    logic [JOB_LEN_W-1:0]      res_size;
    logic [STREAM_USER_W-1:0]  meta;
    logic                      error;
  } job_desc_t;

  // Frame handed to the feeder
  typedef struct packed {
    logic [JOB_LEN_W-1:0]     len;
    logic [STREAM_USER_W-1:0] meta;
    logic [JOB_SLOT_W-1:0]    slot;
  } job_frame_t;

  // Slot of a job in flight
  typedef struct packed {
    logic [JOB_BEAT_ADDR_W-1:0] res_beat;
    logic [JOB_LEN_W-1:0]       res_size;
    logic [JOB_IDX_W-1:0]       index;
  } job_slot_t;

  // Completion entry before it is placed in a beat
  typedef struct packed {
    logic [STREAM_USER_W-1:0] meta;
    logic [JOB_IDX_W-1:0]     index;
    logic [JOB_IDX_W-1:0]     length;
    logic [CPL_STATUS_W-1:0]  status;
  } job_cpl_t;

  // Read data beat of the memory master
  typedef struct packed {
    logic [MEM_DATA_W-1:0] data;
    logic                  error;
  } job_rbeat_t;

  // Write data beat
  typedef struct packed {
    logic [MEM_DATA_W-1:0]   data;
    logic [MEM_DATA_W/8-1:0] strb;
  } job_wbeat_t;

  // Result burst waiting for its write address, with the completion it closes
  typedef struct packed {
    logic                       burst;
    logic [JOB_BEAT_ADDR_W-1:0] beat;
    logic [3:0]                 len;
    logic                       closes;
    job_cpl_t                   cpl;
  } job_awq_t;

  // Result burst waiting for its write response
  typedef struct packed {
    logic     closes;
    job_cpl_t cpl;
  } job_bq_t;

  // Kind of a write whose data is still due
  typedef struct packed {
    logic       cpl;
    logic [3:0] len;
  } job_worder_t;

  // Completion write waiting for its data beat
  typedef struct packed {
    logic [1:0] pos;
    job_cpl_t   cpl;
    logic       phase;
  } job_cpl_beat_t;

  // Saturate a beat count at a burst
  function automatic logic [4:0] job_sat16(input logic [16:0] value);
    return (value > 17'd16) ? 5'd16 : value[4:0];
  endfunction

endpackage

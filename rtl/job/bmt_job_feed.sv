// Packet beats into the ingress stream

module bmt_job_feed
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input  logic                     clk,
  input  logic                     core_rst_n,

  // Frames from the fetcher
  input  logic                     fetch_feed_valid,
  output logic                     feed_fetch_ready,
  input  job_frame_t               fetch_feed_frame,
  output logic                     feed_fetch_beat_pop,

  // Packet read data
  input  logic                     mem_job_rvalid,
  input  logic [MEM_ID_W-1:0]      mem_job_rid,
  input  logic [MEM_DATA_W-1:0]    mem_job_rdata,
  input  logic [1:0]               mem_job_rresp,

  // Read errors by slot
  output logic                     feed_slots_err_valid,
  output logic [JOB_SLOT_W-1:0]    feed_slots_err_slot,

  // Ingress stream
  output logic [STREAM_DATA_W-1:0] feed_pkt_tdata,
  output logic [STREAM_KEEP_W-1:0] feed_pkt_tkeep,
  output logic                     feed_pkt_tlast,
  output logic [STREAM_USER_W-1:0] feed_pkt_tuser,
  output logic                     feed_pkt_tvalid,
  input  logic                     pkt_feed_tready,

  output logic                     feed_all_busy
);

  logic                   beat_push;
  job_rbeat_t             beat_in;
  logic                   beat_in_ready;
  logic                   beat_valid;
  job_rbeat_t             beat_head;
  logic                   frame_valid;
  job_frame_t             frame_head;
  logic                   take;
  logic                   first_q;
  logic                   error_q;
  logic [JOB_BEATS_W-1:0] beat_count_q;
  logic [JOB_BEATS_W-1:0] last_beat;
  logic                   is_last;
  logic                   error_now;
  logic [5:0]             tail_bytes;
  logic                   feed_unused;

  // Buffer packet beats; the fetcher reserves room before each read
  assign beat_push = mem_job_rvalid && (mem_job_rid == JOB_ID_PKT);
  assign beat_in.data = mem_job_rdata;
  assign beat_in.error = mem_job_rresp[1];

  bmt_fifo_ram #(
    .WIDTH ($bits(job_rbeat_t)),
    .DEPTH (JOB_PKT_DEPTH)
  ) u_beat_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (beat_push),
    .in_ready  (beat_in_ready),
    .in_data   (beat_in),
    .out_valid (beat_valid),
    .out_ready (take),
    .out_data  (beat_head)
  );

  bmt_fifo #(
    .WIDTH ($bits(job_frame_t)),
    .DEPTH (JOB_FRAME_DEPTH)
  ) u_frame_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (fetch_feed_valid),
    .in_ready  (feed_fetch_ready),
    .in_data   (fetch_feed_frame),
    .out_valid (frame_valid),
    .out_ready (take && is_last),
    .out_data  (frame_head)
  );

  // Shape the beat
  assign last_beat = JOB_BEATS_W'((frame_head.len - 1'b1) >> JOB_BEAT_SHIFT);
  assign is_last = beat_count_q == last_beat;
  assign tail_bytes = frame_head.len[5:0];
  assign error_now = error_q || beat_head.error;

  always_comb begin
    feed_pkt_tkeep = '1;
    if (is_last && (tail_bytes != '0)) begin
      feed_pkt_tkeep = (STREAM_KEEP_W'(1) << tail_bytes) - 1'b1;
    end
  end

  always_comb begin
    feed_pkt_tuser = '0;
    if (first_q) begin
      feed_pkt_tuser = frame_head.meta;
    end
    if (is_last) begin
      feed_pkt_tuser[0] = error_now;
    end
  end

  assign feed_pkt_tdata = beat_head.data;
  assign feed_pkt_tlast = is_last;
  assign feed_pkt_tvalid = beat_valid && frame_valid;
  assign take = feed_pkt_tvalid && pkt_feed_tready;
  assign feed_fetch_beat_pop = take;

  // Track the position in the frame
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      first_q <= 1'b1;
      error_q <= 1'b0;
      beat_count_q <= '0;
    end else if (take) begin
      first_q <= is_last;
      error_q <= !is_last && error_now;
      beat_count_q <= is_last ? '0 : beat_count_q + 1'b1;
    end
  end

  assign feed_slots_err_valid = take && is_last && error_now;
  assign feed_slots_err_slot = frame_head.slot;

  assign feed_all_busy = beat_valid || frame_valid;
  assign feed_unused = ^{mem_job_rresp, beat_in_ready};

endmodule

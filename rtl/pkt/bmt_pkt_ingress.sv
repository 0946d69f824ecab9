// Ingress ring writer

module bmt_pkt_ingress
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
#(
    parameter int unsigned DMEM_BYTES = 262144,
    parameter int unsigned RING_BYTES = 131072
) (
    input logic clk,
    input logic rst_n,

    // Stream beat, past the ingress tracker
    input  logic                     track_ing_valid,
    output logic                     ing_track_ready,
    input  logic [STREAM_DATA_W-1:0] rx_tdata,
    input  logic [STREAM_KEEP_W-1:0] rx_tkeep,
    input  logic                     rx_tlast,
    input  logic [STREAM_USER_W-1:0] rx_tuser,

    // Ring and queue room
    input logic                   rxq_ing_full,
    input logic                   rxq_ing_held,
    input logic [DMEM_ADDR_W-1:0] rxq_ing_oldest,

    // Frame records and progress
    output rx_alloc_t    ing_rxq_alloc,
    output rx_finish_t   ing_rxq_finish,
    output rx_progress_t ing_all_progress,

    // Ring write into data memory
    output logic                   ing_ldm_valid,
    output logic [DMEM_ADDR_W-1:0] ing_ldm_addr,
    output logic [     VBYTES-1:0] ing_ldm_strb,
    output logic [       VLEN-1:0] ing_ldm_data
);

  localparam int unsigned ADDR_W = DMEM_ADDR_W + 1;
  localparam logic [ADDR_W-1:0] RING_BASE = ADDR_W'(DMEM_BYTES - RING_BYTES);
  localparam logic [ADDR_W-1:0] RING_END = ADDR_W'(DMEM_BYTES);
  localparam logic [ADDR_W-1:0] FRAME_MAX = ADDR_W'(PKT_FRAME_MAX);

  if (RING_BYTES * 2 != DMEM_BYTES) begin : g_ring_check
    $error("bmt_pkt_ingress: the ring must be the top half of data memory");
  end

  // Frame state
  logic                      open_q;
  logic [     PKT_FID_W-1:0] fid_q;
  logic [        ADDR_W-1:0] start_q;
  logic [        ADDR_W-1:0] prev_end_q;
  logic [PKT_BEAT_IDX_W-1:0] beat_idx_q;
  logic [     PKT_LEN_W-1:0] length_q;
  logic                      trunc_q;
  logic [              31:0] crc_q;
  logic [        ADDR_W-1:0] wr_end_q;

  // Beat
  logic                      take;
  logic                      first;
  logic [     PKT_CNT_W-1:0] count;
  logic [PKT_BEAT_IDX_W-1:0] beat_idx;
  logic                      in_frame_max;
  logic [        ADDR_W-1:0] beat_addr;
  logic                      beat_write;
  logic [              31:0] crc_in;
  logic [              31:0] crc_next;
  logic [     PKT_LEN_W-1:0] length_next;
  logic                      trunc_next;
  logic [ STREAM_KEEP_W-1:0] word_strb;

  // Placement of the next frame
  logic [     PKT_FID_W-1:0] next_fid;
  logic [        ADDR_W-1:0] frame_end;
  logic [        ADDR_W-1:0] slot_base;
  logic [        ADDR_W-1:0] next_start;

  // Room
  logic [        ADDR_W-1:0] oldest;
  logic [        ADDR_W-1:0] start_limit;
  logic                      ring_room;

  // Accept a first beat only when a largest frame fits from its start in the
  // free part of the ring, which runs circularly from the end of the newest
  // frame to the start of the oldest held one. Equal ends with frames held
  // mean a full ring.
  assign oldest = {1'b0, rxq_ing_oldest};
  assign start_limit = start_q + FRAME_MAX;

  always_comb begin
    if (!rxq_ing_held) begin
      ring_room = 1'b1;
    end else if (oldest == prev_end_q) begin
      ring_room = 1'b0;
    end else if (oldest > prev_end_q) begin
      ring_room = (start_q >= prev_end_q) && (start_limit <= oldest);
    end else begin
      ring_room = (start_q >= prev_end_q) || (start_limit <= oldest);
    end
  end

  assign ing_track_ready = open_q || (ring_room && !rxq_ing_full);
  assign take = track_ing_valid && ing_track_ready;
  assign first = !open_q;

  // Beat position and length
  assign count = pkt_keep_count(rx_tkeep);
  assign beat_idx = first ? '0 : beat_idx_q;
  assign in_frame_max = beat_idx < PKT_BEAT_IDX_W'(PKT_FRAME_BEATS);
  assign beat_addr = start_q + ADDR_W'({beat_idx, 6'b000000});
  assign beat_write = in_frame_max && (count != '0);
  assign length_next = (first ? '0 : length_q) + (in_frame_max ? PKT_LEN_W'(count) : '0);
  assign trunc_next = (!first && trunc_q) || (!in_frame_max && (count != '0));

  // Check the FCS in line
  assign crc_in = first ? PKT_CRC_INIT : crc_q;

  bmt_pkt_crc32 u_crc (
      .crc_in (crc_in),
      .data   (rx_tdata),
      .count  (count),
      .crc_out(crc_next)
  );

  // Place the next frame behind this one, or at the ring base when a largest
  // frame no longer fits before the ring end
  assign next_fid  = fid_q + 1'b1;
  assign frame_end = (start_q + ADDR_W'(length_next) + ADDR_W'(3)) & ~ADDR_W'(3);
  assign slot_base = (frame_end + ADDR_W'(PKT_SLOT_BYTES - 1)) & ~ADDR_W'(PKT_SLOT_BYTES - 1);

  always_comb begin
    if (slot_base + ADDR_W'(pkt_skew(next_fid[3:0])) + FRAME_MAX > RING_END) begin
      next_start = RING_BASE + ADDR_W'(pkt_skew(next_fid[3:0]));
    end else begin
      next_start = slot_base + ADDR_W'(pkt_skew(next_fid[3:0]));
    end
  end

  // Advance the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      fid_q      <= '0;
      start_q    <= RING_BASE;
      prev_end_q <= RING_BASE;
      beat_idx_q <= '0;
      length_q   <= '0;
      trunc_q    <= 1'b0;
      crc_q      <= PKT_CRC_INIT;
    end else if (take) begin
      length_q <= length_next;
      trunc_q  <= trunc_next;
      crc_q    <= crc_next;
      if (rx_tlast) begin
        open_q     <= 1'b0;
        fid_q      <= next_fid;
        start_q    <= next_start;
        prev_end_q <= frame_end;
        beat_idx_q <= '0;
      end else begin
        open_q     <= 1'b1;
        beat_idx_q <= in_frame_max ? beat_idx + 1'b1 : beat_idx;
      end
    end
  end

  // Write pointer of the open frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_end_q <= RING_BASE;
    end else if (take && beat_write) begin
      wr_end_q <= beat_addr + ADDR_W'(PKT_BEAT_BYTES);
    end
  end

  assign ing_all_progress.open = open_q;
  assign ing_all_progress.fid = fid_q;
  assign ing_all_progress.wr_end = open_q ? wr_end_q : start_q;

  // Record the frame at its first beat and at tlast
  assign ing_rxq_alloc.valid = take && first;
  assign ing_rxq_alloc.fid = fid_q;
  assign ing_rxq_alloc.start = start_q[DMEM_ADDR_W-1:0];
  assign ing_rxq_alloc.meta = rx_tlast ? {rx_tuser[STREAM_USER_W-1:1], 1'b0} : rx_tuser;

  assign ing_rxq_finish.valid = take && rx_tlast;
  assign ing_rxq_finish.fid = fid_q;
  assign ing_rxq_finish.length = length_next;
  assign ing_rxq_finish.status.fcs_bad = crc_next != PKT_CRC_RESIDUE;
  assign ing_rxq_finish.status.upstream = rx_tuser[0];
  assign ing_rxq_finish.status.truncated = trunc_next;

  // Write whole words of the beat
  always_comb begin
    for (int unsigned w = 0; w < STREAM_KEEP_W / 4; w++) begin
      word_strb[4*w+:4] = {4{|rx_tkeep[4*w+:4]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ldm_valid <= 1'b0;
    end else begin
      ing_ldm_valid <= take && beat_write;
    end
  end

  always_ff @(posedge clk) begin
    if (take && beat_write) begin
      ing_ldm_addr <= beat_addr[DMEM_ADDR_W-1:0];
      ing_ldm_strb <= word_strb;
      ing_ldm_data <= rx_tdata;
    end
  end

endmodule

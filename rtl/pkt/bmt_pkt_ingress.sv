// Ingress ring writer

module bmt_pkt_ingress
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter int unsigned RING_BYTES = 131072,
  parameter bit          FCS_CHECK  = 1'b1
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
  logic                                  open_q;
  logic [     PKT_FID_W-1:0]             fid_q;
  logic [        ADDR_W-1:0]             start_q;
  logic [        ADDR_W-1:0]             prev_end_q;
  logic [PKT_BEAT_IDX_W-1:0]             beat_idx_q;
  logic [     PKT_LEN_W-1:0]             length_q;
  logic                                  trunc_q;
  logic [              31:0]             crc_q;
  logic [        ADDR_W-1:0]             wr_end_q;

  // Beat
  logic                                  take;
  logic                                  first;
  logic [     PKT_CNT_W-1:0]             count;
  logic [PKT_BEAT_IDX_W-1:0]             beat_idx;
  logic                                  in_frame_max;
  logic [        ADDR_W-1:0]             beat_addr;
  logic                                  beat_write;
  logic [              31:0]             crc_in;
  logic [              31:0]             crc_next;
  logic [     PKT_CNT_W-1:0]             kept;
  logic                                  trunc_next;
  logic [ STREAM_KEEP_W-1:0]             word_strb;

  // Placement of the next frame
  logic [     PKT_FID_W-1:0]             next_fid;
  logic [        ADDR_W-1:0]             end_base;
  logic [        ADDR_W-1:0]             end_slot;
  logic [        ADDR_W-8:0]             slot_up;
  logic [               7:0]             end_sum;
  logic [               7:0]             end_round;
  logic [               2:0][ADDR_W-1:0] start_cand;
  logic [        ADDR_W-1:0]             frame_end;
  logic [        ADDR_W-1:0]             next_start;

  // FCS check stage
  logic                                  chk_valid_q;
  logic                                  chk_first_q;
  logic                                  chk_last_q;
  logic [     PKT_CNT_W-1:0]             chk_count_q;
  logic [     PKT_FID_W-1:0]             chk_fid_q;
  logic [     PKT_CNT_W-1:0]             chk_kept_q;
  logic [     PKT_LEN_W-1:0]             length_next;
  logic                                  chk_trunc_q;
  logic                                  chk_upstream_q;

  // Room
  logic [        ADDR_W-1:0]             oldest;
  logic [        ADDR_W-1:0]             start_limit;
  logic                                  ring_room;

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
  assign kept = in_frame_max ? count : '0;
  assign trunc_next = (!first && trunc_q) || (!in_frame_max && (count != '0));

  // Place the next frame behind this one, or at the ring base when a largest
  // frame no longer fits before the ring end. The candidates for the three
  // slots that the last beat can reach are computed from flops, and the byte
  // count of the beat only selects one, to keep tkeep off the adders.
  assign next_fid = fid_q + 1'b1;
  assign end_base = in_frame_max ? beat_addr : start_q + FRAME_MAX;
  assign end_slot = end_base & ~ADDR_W'(PKT_SLOT_BYTES - 1);
  assign slot_up = end_slot[ADDR_W-1:7] + 1'b1;
  assign end_sum = {1'b0, end_base[6:0]} + {1'b0, kept};
  assign end_round = (end_sum + 8'd3) & ~8'd3;

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      logic [ADDR_W-1:0] base;
      base = end_slot + ADDR_W'(PKT_SLOT_BYTES * k);
      if (base + ADDR_W'(pkt_skew(next_fid[3:0])) + FRAME_MAX > RING_END) begin
        start_cand[k] = RING_BASE + ADDR_W'(pkt_skew(next_fid[3:0]));
      end else begin
        start_cand[k] = base + ADDR_W'(pkt_skew(next_fid[3:0]));
      end
    end
  end

  always_comb begin
    if (end_sum == '0) begin
      next_start = start_cand[0];
    end else if (end_sum <= 8'(PKT_SLOT_BYTES)) begin
      next_start = start_cand[1];
    end else begin
      next_start = start_cand[2];
    end
  end

  assign frame_end = {(end_round[7] ? slot_up : end_slot[ADDR_W-1:7]), end_round[6:0]};

  // Advance the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      fid_q      <= '0;
      start_q    <= RING_BASE;
      prev_end_q <= RING_BASE;
      beat_idx_q <= '0;
      trunc_q    <= 1'b0;
    end else if (take) begin
      trunc_q <= trunc_next;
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

  // Record the frame at its first beat
  assign ing_rxq_alloc.valid = take && first;
  assign ing_rxq_alloc.fid = fid_q;
  assign ing_rxq_alloc.start = start_q[DMEM_ADDR_W-1:0];
  assign ing_rxq_alloc.meta = rx_tlast ? {rx_tuser[STREAM_USER_W-1:1], 1'b0} : rx_tuser;

  // Check the FCS one cycle behind the beat, from the registered beat, and
  // record length and status then; egress sees the frame done a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q <= 1'b0;
    end else begin
      chk_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      chk_first_q    <= first;
      chk_last_q     <= rx_tlast;
      chk_count_q    <= count;
      chk_fid_q      <= fid_q;
      chk_kept_q     <= kept;
      chk_trunc_q    <= trunc_next;
      chk_upstream_q <= rx_tuser[0];
    end
  end

  assign crc_in = chk_first_q ? PKT_CRC_INIT : crc_q;
  assign length_next = (chk_first_q ? '0 : length_q) + PKT_LEN_W'(chk_kept_q);

  bmt_pkt_crc32 u_crc (
    .crc_in (crc_in),
    .data   (ing_ldm_data),
    .count  (chk_count_q),
    .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q    <= PKT_CRC_INIT;
      length_q <= '0;
    end else if (chk_valid_q) begin
      crc_q    <= crc_next;
      length_q <= length_next;
    end
  end

  assign ing_rxq_finish.valid = chk_valid_q && chk_last_q;
  assign ing_rxq_finish.fid = chk_fid_q;
  assign ing_rxq_finish.length = length_next;
  assign ing_rxq_finish.status.fcs_bad = FCS_CHECK && (crc_next != PKT_CRC_RESIDUE);
  assign ing_rxq_finish.status.upstream = chk_upstream_q;
  assign ing_rxq_finish.status.truncated = chk_trunc_q;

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

  // Load the data of every beat, written or not, because the FCS check reads it
  always_ff @(posedge clk) begin
    if (take) begin
      ing_ldm_addr <= beat_addr[DMEM_ADDR_W-1:0];
      ing_ldm_strb <= word_strb;
      ing_ldm_data <= rx_tdata;
    end
  end

endmodule

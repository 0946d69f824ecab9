// Egress assembler and FCS append

module bmt_pkt_egr_asm
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Chunks from the reader
  input  logic                   rd_asm_valid,
  input  chunk_info_t            rd_asm_info,
  input  logic        [VLEN-1:0] rd_asm_data,
  input  logic                   rd_asm_more,
  output logic                   asm_rd_pop,

  // Beats to the egress tracker
  output logic         asm_track_valid,
  output stream_beat_t asm_track_beat,
  input  logic         track_asm_ready,

  output logic asm_busy
);

  localparam int unsigned ACC_BYTES = 2 * PKT_BEAT_BYTES;
  localparam int unsigned FILL_W = PKT_CNT_W + 1;

  // Accumulator of one frame's bytes
  logic      [8*ACC_BYTES-1:0] acc_q;
  logic      [     FILL_W-1:0] fill_q;
  logic                        tail_q;
  logic                        first_pend_q;
  logic                        bad_q;
  logic                        fcs_q;
  logic      [           63:0] meta_q;

  logic                        hold_full;
  logic                        emit_avail;
  logic                        emit;
  egr_beat_t                   emit_beat;
  logic      [     FILL_W-1:0] emit_count;
  logic      [     FILL_W-1:0] fill_after;
  logic                        tail_after;
  logic                        append;
  logic      [8*ACC_BYTES-1:0] acc_shifted;
  logic      [8*ACC_BYTES-1:0] chunk_placed;
  logic      [       VLEN-1:0] chunk_kept;
  logic                        info_unused;

  // FCS stage
  logic                        f_valid_q;
  egr_beat_t                   f_beat_q;
  logic                        f_extra_q;
  logic      [           31:0] crc_q;
  logic      [           31:0] crc_in;
  logic      [           31:0] crc_next;
  logic                        f_ready;
  logic                        f_append;
  logic                        f_split;
  logic      [           31:0] fcs_value;
  logic      [       VLEN-1:0] fcs_placed;
  logic      [       VLEN-1:0] fcs_spill;
  logic                        f_move;
  stream_beat_t                f_out_beat;

  // Skid stage, which keeps the FCS stage's ready off the egress ready input
  logic                        skid_valid_q;
  stream_beat_t                skid_beat_q;

  // Emit a full beat, or the tail of a frame whose last chunk is in. A frame
  // can end only on a beat that carries bytes, so a beat that empties the
  // accumulator waits until the reader shows that more bytes follow or the
  // last chunk is in.
  assign hold_full = !tail_q && !rd_asm_more && (fill_q == FILL_W'(PKT_BEAT_BYTES));
  assign emit_avail = ((fill_q >= FILL_W'(PKT_BEAT_BYTES)) && !hold_full) || (tail_q && (fill_q != '0));
  assign emit = emit_avail && f_ready;
  assign emit_count = (fill_q >= FILL_W'(PKT_BEAT_BYTES)) ? FILL_W'(PKT_BEAT_BYTES) : fill_q;

  assign emit_beat.data = acc_q[VLEN-1:0];
  assign emit_beat.count = PKT_CNT_W'(emit_count);
  assign emit_beat.first = first_pend_q;
  assign emit_beat.last = tail_q && (fill_q <= FILL_W'(PKT_BEAT_BYTES));
  assign emit_beat.bad = bad_q;
  assign emit_beat.fcs = fcs_q;
  assign emit_beat.meta = meta_q;

  assign fill_after = fill_q - (emit ? emit_count : '0);
  assign tail_after = tail_q && !(emit && emit_beat.last);

  // Append the next chunk behind the bytes kept; a frame's first chunk waits
  // until the previous frame has left
  assign append = rd_asm_valid && !tail_after
                && (rd_asm_info.first ? (fill_after == '0) : (fill_after <= FILL_W'(PKT_BEAT_BYTES)));
  assign asm_rd_pop = append;
  assign info_unused = rd_asm_info.need_data ^ (^rd_asm_info.tag);

  always_comb begin
    for (int unsigned b = 0; b < PKT_BEAT_BYTES; b++) begin
      chunk_kept[8*b+:8] = (PKT_CNT_W'(b) < rd_asm_info.count) ? rd_asm_data[8*b+:8] : 8'h00;
    end
  end

  // Keep only the bytes below the fill, so that stale bytes never reach a beat
  always_comb begin
    acc_shifted = emit ? (acc_q >> VLEN) : acc_q;
    for (int unsigned b = 0; b < ACC_BYTES; b++) begin
      if (FILL_W'(b) >= fill_after) begin
        acc_shifted[8*b+:8] = 8'h00;
      end
    end
  end
  assign chunk_placed = {{VLEN{1'b0}}, chunk_kept} << {fill_after, 3'b000};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q       <= '0;
      tail_q       <= 1'b0;
      first_pend_q <= 1'b0;
    end else begin
      fill_q <= fill_after + (append ? FILL_W'(rd_asm_info.count) : '0);
      tail_q <= tail_after || (append && rd_asm_info.last);
      if (append && rd_asm_info.first) begin
        first_pend_q <= 1'b1;
      end else if (emit) begin
        first_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit || append) begin
      acc_q <= acc_shifted | (append ? chunk_placed : '0);
    end
    if (append && rd_asm_info.first) begin
      meta_q <= rd_asm_info.meta;
      fcs_q  <= rd_asm_info.fcs;
    end
    if (append && rd_asm_info.last) begin
      bad_q <= rd_asm_info.bad;
    end
  end

  // Run the FCS over each beat as it enters the FCS stage
  assign crc_in = emit_beat.first ? PKT_CRC_INIT : crc_q;

  bmt_pkt_crc32 u_crc (
    .crc_in (crc_in),
    .data   (emit_beat.data),
    .count  (emit_beat.count),
    .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= PKT_CRC_INIT;
    end else if (emit) begin
      crc_q <= crc_next;
    end
  end

  // A last beat with more than 60 bytes spills part of the FCS into one more beat
  assign f_append = f_beat_q.last && f_beat_q.fcs;
  assign f_split  = f_append && (f_beat_q.count > PKT_CNT_W'(PKT_BEAT_BYTES - PKT_FCS_BYTES));
  assign f_move   = f_valid_q && !skid_valid_q;
  assign f_ready  = !f_valid_q || (f_move && (f_extra_q || !f_split));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid_q <= 1'b0;
      f_extra_q <= 1'b0;
    end else begin
      if (f_ready) begin
        f_valid_q <= emit;
      end
      if (f_move) begin
        f_extra_q <= f_split && !f_extra_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      f_beat_q <= emit_beat;
    end
  end

  // A frame with a bad ingress status leaves with its FCS inverted
  assign fcs_value = f_beat_q.bad ? crc_q : ~crc_q;
  assign fcs_placed = {{(VLEN - 32) {1'b0}}, fcs_value} << {f_beat_q.count, 3'b000};
  assign fcs_spill = {{(VLEN - 32) {1'b0}}, fcs_value}
                   >> {PKT_CNT_W'(PKT_BEAT_BYTES) - f_beat_q.count, 3'b000};

  always_comb begin
    f_out_beat = '0;
    if (f_extra_q) begin
      f_out_beat.data = fcs_spill;
      f_out_beat.keep = pkt_count_mask(f_beat_q.count - PKT_CNT_W'(PKT_BEAT_BYTES - PKT_FCS_BYTES));
      f_out_beat.last = 1'b1;
      f_out_beat.user[0] = f_beat_q.bad;
    end else begin
      f_out_beat.data = f_beat_q.data | (f_append ? fcs_placed : '0);
      if (f_append && !f_split) begin
        f_out_beat.keep = pkt_count_mask(f_beat_q.count + PKT_CNT_W'(PKT_FCS_BYTES));
      end else if (f_split) begin
        f_out_beat.keep = '1;
      end else begin
        f_out_beat.keep = pkt_count_mask(f_beat_q.count);
      end
      f_out_beat.last = f_beat_q.last && !f_split;
      if (f_beat_q.first) begin
        f_out_beat.user = f_beat_q.meta;
      end
      if (f_out_beat.last) begin
        f_out_beat.user[0] = f_beat_q.bad;
      end
    end
  end

  // Hold a beat that the tracker refuses. The skid register loads whenever it
  // is empty, so its enable comes from a flop, and only its valid bit follows
  // the tracker's ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !track_asm_ready;
    end else begin
      skid_valid_q <= f_valid_q && !track_asm_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid_q) begin
      skid_beat_q <= f_out_beat;
    end
  end

  assign asm_track_valid = skid_valid_q || f_valid_q;
  assign asm_track_beat = skid_valid_q ? skid_beat_q : f_out_beat;
  assign asm_busy = skid_valid_q || f_valid_q || (fill_q != '0) || tail_q;

endmodule

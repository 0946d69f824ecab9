// Stream trackers on the block reset

module bmt_pkt_track
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic core_track_up,

  // Ingress stream
  input  logic rx_tvalid,
  input  logic rx_tlast,
  output logic rx_tready,
  output logic track_ing_valid,
  input  logic ing_track_ready,

  // Egress stream
  input  logic                             asm_track_valid,
  input  stream_beat_t                     asm_track_beat,
  output logic                             track_asm_ready,
  output logic         [STREAM_DATA_W-1:0] tx_tdata,
  output logic         [STREAM_KEEP_W-1:0] tx_tkeep,
  output logic                             tx_tlast,
  output logic         [STREAM_USER_W-1:0] tx_tuser,
  output logic                             tx_tvalid,
  input  logic                             tx_tready
);

  // Ingress: remember an open upstream frame, and after a core reset drop
  // its remaining beats up to tlast
  logic rx_in_frame_q;
  logic rx_drop_q;
  logic rx_take;
  logic rx_drop_set;
  logic rx_drop_clear;

  // Keep the block reset in the ready, because core_track_up and the ingress
  // ready come from flops under the core reset, which this module does not see
  assign rx_tready = rst_n && core_track_up && (rx_drop_q || ing_track_ready);
  assign track_ing_valid = rx_tvalid && core_track_up && !rx_drop_q;
  assign rx_take = rx_tvalid && rx_tready;
  assign rx_drop_set = !core_track_up && rx_in_frame_q;
  assign rx_drop_clear = rx_take && rx_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_frame_q <= 1'b0;
      rx_drop_q     <= 1'b0;
    end else begin
      if (rx_take) begin
        rx_in_frame_q <= !rx_tlast;
      end
      // Load set and clear under one enable, the set first. The two can never
      // meet, and an exclusive if chain leaves an unreachable x default in the
      // equivalence reference, which loosens the routed-netlist proof.
      if (rx_drop_set || rx_drop_clear) begin
        rx_drop_q <= rx_drop_set;
      end
    end
  end

  // Egress: the output register is kept through a core reset, and a frame
  // left open by it is closed with a one-byte last beat flagged as an error
  logic         tx_valid_q;
  logic         tx_in_frame_q;
  logic         tx_close_q;
  logic         tx_free;
  logic         tx_load;
  logic         tx_close;
  logic         tx_close_set;
  stream_beat_t tx_close_beat;
  stream_beat_t tx_beat_q;

  assign tx_free = !tx_valid_q || tx_tready;
  assign tx_close = tx_close_q && core_track_up && tx_free;
  assign track_asm_ready = tx_free && core_track_up && !tx_close_q;
  assign tx_load = asm_track_valid && track_asm_ready;
  assign tx_close_set = !core_track_up && tx_in_frame_q;

  // Build the closing beat
  always_comb begin
    tx_close_beat      = '0;
    tx_close_beat.keep = STREAM_KEEP_W'(1);
    tx_close_beat.last = 1'b1;
    tx_close_beat.user = STREAM_USER_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q    <= 1'b0;
      tx_in_frame_q <= 1'b0;
      tx_close_q    <= 1'b0;
    end else begin
      if (tx_close || tx_load) begin
        tx_valid_q <= 1'b1;
      end else if (tx_tready) begin
        tx_valid_q <= 1'b0;
      end
      if (tx_close || tx_load) begin
        tx_in_frame_q <= !tx_close && !asm_track_beat.last;
      end
      if (tx_close_set || tx_close) begin
        tx_close_q <= tx_close_set;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_close || tx_load) begin
      tx_beat_q <= tx_close ? tx_close_beat : asm_track_beat;
    end
  end

  assign tx_tvalid = tx_valid_q;
  assign tx_tdata  = tx_beat_q.data;
  assign tx_tkeep  = tx_beat_q.keep;
  assign tx_tlast  = tx_beat_q.last;
  assign tx_tuser  = tx_beat_q.user;

endmodule

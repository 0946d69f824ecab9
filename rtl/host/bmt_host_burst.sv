// Host address channel and burst stepping

module bmt_host_burst
  import bmt_pkg::*;
  import bmt_host_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   host_ready_enable,

  // AXI address channel
  input  logic [HOST_ID_W-1:0]   ax_id,
  input  logic [HOST_ADDR_W-1:0] ax_addr,
  input  logic [7:0]             ax_len,
  input  logic [1:0]             ax_burst,
  input  logic                   ax_valid,
  output logic                   ax_ready,

  // Current beat
  input  logic                   beat_done,
  output logic                   burst_valid,
  output logic [HOST_ID_W-1:0]   burst_id,
  output logic [1:0]             burst_type,
  output logic [HOST_ADDR_W-1:3] beat_word,
  output logic                   last_beat
);

  localparam int unsigned BURST_W = $bits(host_burst_t);

  host_burst_t ax_in;
  logic        ax_in_ready;
  logic        ax_out_valid;
  logic        ax_out_ready;
  host_burst_t ax_out;

  logic                   burst_valid_q;
  logic [HOST_ID_W-1:0]   burst_id_q;
  logic [1:0]             burst_type_q;
  logic [HOST_ADDR_W-1:3] beat_word_q;
  logic [7:0]             beats_left_q;

  // Queue bursts
  assign ax_in.id = ax_id;
  assign ax_in.addr = ax_addr;
  assign ax_in.len = ax_len;
  assign ax_in.burst = ax_burst;

  bmt_fifo #(
    .WIDTH (BURST_W),
    .DEPTH (2)
  ) u_ax_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (ax_valid && host_ready_enable),
    .in_ready  (ax_in_ready),
    .in_data   (ax_in),
    .out_valid (ax_out_valid),
    .out_ready (ax_out_ready),
    .out_data  (ax_out)
  );

  assign ax_ready = ax_in_ready && host_ready_enable;

  // Take the next burst after the last beat of this one
  assign last_beat = beats_left_q == '0;
  assign ax_out_ready = !burst_valid_q || (beat_done && last_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
      burst_id_q <= '0;
      burst_type_q <= '0;
      beat_word_q <= '0;
      beats_left_q <= '0;
    end else if (ax_out_ready) begin
      burst_valid_q <= ax_out_valid;
      if (ax_out_valid) begin
        burst_id_q   <= ax_out.id;
        burst_type_q <= ax_out.burst;
        beat_word_q  <= ax_out.addr[HOST_ADDR_W-1:3];
        beats_left_q <= ax_out.len;
      end
    end else if (beat_done) begin
      beats_left_q <= beats_left_q - 1'b1;
      if (burst_type_q == AXI_BURST_INCR) begin
        beat_word_q <= beat_word_q + 1'b1;
      end
    end
  end

  assign burst_valid = burst_valid_q;
  assign burst_id = burst_id_q;
  assign burst_type = burst_type_q;
  assign beat_word = beat_word_q;

endmodule

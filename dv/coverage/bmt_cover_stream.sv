// Packet port cover probe

module bmt_cover_stream
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rx_tvalid,
    input logic                     rx_tready,
    input logic                     rx_tlast,
    input logic [STREAM_KEEP_W-1:0] rx_tkeep,
    input logic                     tx_tvalid,
    input logic                     tx_tready,
    input logic                     tx_tlast,
    input logic [STREAM_KEEP_W-1:0] tx_tkeep,
    input logic [STREAM_USER_W-1:0] tx_tuser,
    input rx_finish_t               ing_rxq_finish
);

  logic rx_last_take;
  logic tx_last_take;

  assign rx_last_take = rx_tvalid && rx_tready && rx_tlast;
  assign tx_last_take = tx_tvalid && tx_tready && tx_tlast;

  // Frames that end one byte into their last beat
  cp_rx_end_one_byte :
  cover property (@(posedge clk) disable iff (!rst_n) rx_last_take && (rx_tkeep == STREAM_KEEP_W'(1)));
  cp_tx_end_one_byte :
  cover property (@(posedge clk) disable iff (!rst_n) tx_last_take && (tx_tkeep == STREAM_KEEP_W'(1)));

  // Error outcomes of ingress frames, and bad frames sent on egress
  cp_rx_fcs_bad :
  cover property (@(posedge clk) disable iff (!rst_n) ing_rxq_finish.valid && ing_rxq_finish.status.fcs_bad);
  cp_rx_upstream :
  cover property (@(posedge clk) disable iff (!rst_n) ing_rxq_finish.valid && ing_rxq_finish.status.upstream);
  cp_rx_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) ing_rxq_finish.valid && ing_rxq_finish.status.truncated);
  cp_tx_error :
  cover property (@(posedge clk) disable iff (!rst_n) tx_last_take && tx_tuser[0]);

endmodule

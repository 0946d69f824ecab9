// Ring releases in descriptor order and behind older accesses

module bmt_pkt_release_chk
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 egr_txq_pop,
  input tx_desc_t             txq_egr_desc,
  input logic                 rel_rxq_release,
  input logic [PKT_FID_W-1:0] rel_rxq_fid,
  input logic                 rxq_rel_present,
  input logic                 rxq_rel_done,
  input pkt_order_t           core_egr_order
);

  localparam int unsigned QUEUE = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  logic [QUEUE-1:0][PKT_FID_W-1:0] fid_q;
  logic [QUEUE-1:0][SEQ_W-1:0]     seq_q;
  logic [QUEUE_W:0]                head_q;
  logic [QUEUE_W:0]                tail_q;
  logic                            queue_push;

  // Queue every releasing descriptor as the tx queue hands it over
  assign queue_push = egr_txq_pop && txq_egr_desc.release_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (queue_push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (rel_rxq_release) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      fid_q[tail_q[QUEUE_W-1:0]] <= txq_egr_desc.fid;
      seq_q[tail_q[QUEUE_W-1:0]] <= txq_egr_desc.seq;
    end
  end

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_rxq_release |-> head_q != tail_q && rel_rxq_fid == fid_q[head_q[QUEUE_W-1:0]])
  else $error("release of frame %0d out of descriptor order", rel_rxq_fid);

  a_release_behind_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_rxq_release |-> !(core_egr_order.perform_valid
                             && seq_older(
      core_egr_order.perform_seq, seq_q[head_q[QUEUE_W-1:0]]
  )))
  else $error("release of frame %0d ahead of an older unperformed access", rel_rxq_fid);

  a_release_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_rxq_release |-> !rxq_rel_present || rxq_rel_done)
  else $error("release of frame %0d before its tlast", rel_rxq_fid);

endmodule

// Transmit queue invariants

module bmt_pkt_txq_chk
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
#(
  localparam int unsigned BANKS  = NUM_LANES,
  localparam int unsigned BANK_W = $clog2(BANKS),
  localparam int unsigned WORD_W = $clog2(PKT_TXQ_DEPTH / BANKS)
) (
  input logic clk,
  input logic rst_n,

  // Pushes
  input logic                                       push,
  input logic     [  NUM_LANES-1:0]                 port_txq_lane_en,
  input logic     [    NUM_LANES:0][PKT_RANK_W-1:0] lane_rank,
  input logic     [ PKT_RANK_W-1:0]                 push_count,
  input tx_desc_t [  NUM_LANES-1:0]                 lane_desc,
  input logic     [PKT_TXQ_IDX_W:0]                 txq_port_free,

  // Pointers and banks
  input logic [PKT_TXQ_IDX_W-1:0]                head_q,
  input logic [PKT_TXQ_IDX_W-1:0]                tail_q,
  input logic [  PKT_TXQ_IDX_W:0]                count_q,
  input logic [        BANKS-1:0][NUM_LANES-1:0] bank_lane_hit,
  input logic [        BANKS-1:0]                bank_rd_en,
  input logic [        BANKS-1:0][   WORD_W-1:0] bank_rd_addr,
  input logic                                    bypass_q,

  // Egress
  input logic     txq_egr_valid,
  input tx_desc_t txq_egr_desc,
  input logic     egr_txq_pop
);

  tx_desc_t [PKT_TXQ_DEPTH-1:0]             shadow_q;
  logic     [        BANKS-1:0]             rd_en_q;
  logic     [        BANKS-1:0][WORD_W-1:0] rd_addr_q;
  logic     [       BANK_W-1:0]             head_bank;

  // Keep every entry in flops, written as the queue's specification places it
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < PKT_TXQ_DEPTH; e++) begin
      logic [PKT_TXQ_IDX_W-1:0] distance;
      distance = PKT_TXQ_IDX_W'(e) - tail_q;
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        if (push && port_txq_lane_en[i] && (PKT_RANK_W'(distance) == lane_rank[i])) begin
          shadow_q[e] <= lane_desc[i];
        end
      end
    end
  end

  // Remember last cycle's bank reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q <= '0;
    end else begin
      rd_en_q <= bank_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    rd_addr_q <= bank_rd_addr;
  end

  assign head_bank = head_q[BANK_W-1:0];

  // Egress sees the descriptor queued at the head
  a_txq_head_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_egr_valid |-> txq_egr_desc == shadow_q[head_q])
  else $error("bmt_pkt_txq_chk: head descriptor differs from entry %0d", head_q);

  a_txq_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_egr_valid && !egr_txq_pop |=> txq_egr_valid && $stable(
      txq_egr_desc
  ))
  else $error("bmt_pkt_txq_chk: head descriptor changed before its pop");

  // Bank data is used only in the cycle after it was read
  a_txq_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_egr_valid && !bypass_q |-> rd_en_q[head_bank]
                                  && (rd_addr_q[head_bank] == head_q[PKT_TXQ_IDX_W-1:BANK_W]))
  else $error("bmt_pkt_txq_chk: head entry %0d was not read in the cycle before", head_q);

  a_txq_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_q |-> $past(push))
  else $error("bmt_pkt_txq_chk: bypass without a push");

  // Each bank takes at most one lane, and a push only lands on free entries
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_txq_bank_write :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> $onehot0(bank_lane_hit[b]))
    else $error("bmt_pkt_txq_chk: two lanes write bank %0d", b);
  end

  a_txq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> (PKT_TXQ_IDX_W + 1)'(push_count) <= txq_port_free)
  else $error("bmt_pkt_txq_chk: push of %0d descriptors with %0d free", push_count, txq_port_free);

  a_txq_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_q <= (PKT_TXQ_IDX_W + 1)'(PKT_TXQ_DEPTH))
    && ((tail_q - head_q) == count_q[PKT_TXQ_IDX_W-1:0]))
  else $error("bmt_pkt_txq_chk: count %0d with head %0d and tail %0d", count_q, head_q, tail_q);

  a_txq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) egr_txq_pop |-> txq_egr_valid)
  else $error("bmt_pkt_txq_chk: pop of an empty queue");

endmodule

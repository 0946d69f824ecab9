// Transmit queue

module bmt_pkt_txq
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Queue instructions
  input  logic                                       port_txq_valid,
  input  pktq_op_e                                   port_txq_op,
  input  logic     [      SEQ_W-1:0]                 port_txq_seq,
  input  logic     [  NUM_LANES-1:0]                 port_txq_lane_en,
  input  logic     [    NUM_LANES:0][PKT_RANK_W-1:0] port_txq_lane_rank,
  input  logic     [  NUM_LANES-1:0][    LANE_W-1:0] port_txq_word_a,
  input  logic     [  NUM_LANES-1:0][    LANE_W-1:0] port_txq_word_b,
  output logic     [PKT_TXQ_IDX_W:0]                 txq_port_free,

  // Head descriptor to egress
  output logic     txq_egr_valid,
  output tx_desc_t txq_egr_desc,
  input  logic     egr_txq_pop
);

  // Per-lane staging of second segments and metadata
  logic     [    NUM_LANES-1:0][    LANE_W-1:0] seg_stage_q;
  logic     [    NUM_LANES-1:0][          63:0] meta_stage_q;

  // Descriptor ring
  tx_desc_t [PKT_TXQ_DEPTH-1:0]                 desc_q;
  logic     [PKT_TXQ_IDX_W-1:0]                 head_q;
  logic     [PKT_TXQ_IDX_W-1:0]                 tail_q;
  logic     [  PKT_TXQ_IDX_W:0]                 count_q;

  logic     [      NUM_LANES:0][PKT_RANK_W-1:0] lane_rank;
  logic     [   PKT_RANK_W-1:0]                 push_count;
  logic                                         push;
  tx_desc_t [    NUM_LANES-1:0]                 lane_desc;

  // Stage second segments and metadata per lane
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      if (port_txq_valid && port_txq_lane_en[i] && (port_txq_op == PKTQ_TXSEG)) begin
        seg_stage_q[i] <= port_txq_word_a[i];
      end
      if (port_txq_valid && port_txq_lane_en[i] && (port_txq_op == PKTQ_TXMETA)) begin
        meta_stage_q[i] <= {port_txq_word_b[i], port_txq_word_a[i]};
      end
    end
  end

  // Rank of each active lane, which orders the pushed descriptors
  assign lane_rank = port_txq_lane_rank;
  assign push_count = lane_rank[NUM_LANES];

  assign push = port_txq_valid && (port_txq_op == PKTQ_TXPUSH);

  // Unpack the descriptor words of each lane
  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      lane_desc[i].seq = port_txq_seq;
      lane_desc[i].fid = port_txq_word_a[i][PKT_W_FID_LSB+:PKT_FID_W];
      lane_desc[i].seg1_addr = port_txq_word_a[i][PKT_W_ADDR_LSB+:DMEM_ADDR_W];
      lane_desc[i].seg1_end = seg_end_e'(port_txq_word_a[i][PKT_W_KIND_LSB+:2]);
      lane_desc[i].seg1_len = port_txq_word_b[i][PKT_LEN_W-1:0];
      lane_desc[i].fcs = port_txq_word_a[i][PKT_W_FCS];
      lane_desc[i].release_ring = port_txq_word_a[i][PKT_W_RELEASE];
      lane_desc[i].seg2 = port_txq_word_a[i][PKT_W_SEG2];
      lane_desc[i].seg2_first = port_txq_word_b[i][PKT_W_SEG2_FIRST];
      lane_desc[i].seg2_addr = seg_stage_q[i][PKT_W_ADDR_LSB+:DMEM_ADDR_W];
      lane_desc[i].seg2_len = seg_stage_q[i][PKT_W_SEG_LEN_LSB+:PKT_LEN_W];
      lane_desc[i].meta_staged = port_txq_word_a[i][PKT_W_META];
      lane_desc[i].meta = meta_stage_q[i];
    end
  end

  // Write each active lane's descriptor behind the tail in lane order. Each
  // entry compares its distance from the tail with the lane ranks, which keeps
  // the tail adder off the path from the ranks to the entries.
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < PKT_TXQ_DEPTH; e++) begin
      logic [PKT_TXQ_IDX_W-1:0] distance;
      distance = PKT_TXQ_IDX_W'(e) - tail_q;
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        if (push && port_txq_lane_en[i] && (PKT_RANK_W'(distance) == lane_rank[i])) begin
          desc_q[e] <= lane_desc[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + PKT_TXQ_IDX_W'(push_count);
      end
      if (egr_txq_pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (push ? (PKT_TXQ_IDX_W + 1)'(push_count) : '0) - (PKT_TXQ_IDX_W + 1)'(egr_txq_pop);
    end
  end

  assign txq_port_free = (PKT_TXQ_IDX_W + 1)'(PKT_TXQ_DEPTH) - count_q;
  assign txq_egr_valid = count_q != '0;
  assign txq_egr_desc  = desc_q[head_q];

endmodule

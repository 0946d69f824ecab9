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

  // One bank per lane, so that the entries of one push fall in distinct banks
  localparam int unsigned BANKS = NUM_LANES;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_WORDS = PKT_TXQ_DEPTH / BANKS;
  localparam int unsigned WORD_W = $clog2(BANK_WORDS);
  localparam int unsigned DESC_W = $bits(tx_desc_t);

  // Per-lane staging of second segments and metadata
  logic     [    NUM_LANES-1:0][    LANE_W-1:0] seg_stage_q;
  logic     [    NUM_LANES-1:0][          63:0] meta_stage_q;

  // Queue pointers
  logic     [PKT_TXQ_IDX_W-1:0]                 head_q;
  logic     [PKT_TXQ_IDX_W-1:0]                 head_next;
  logic     [PKT_TXQ_IDX_W-1:0]                 tail_q;
  logic     [  PKT_TXQ_IDX_W:0]                 count_q;
  logic                                         several;

  logic     [      NUM_LANES:0][PKT_RANK_W-1:0] lane_rank;
  logic     [   PKT_RANK_W-1:0]                 push_count;
  logic                                         push;
  tx_desc_t [    NUM_LANES-1:0]                 lane_desc;
  tx_desc_t                                     first_desc;

  // Banks
  logic     [        BANKS-1:0][ NUM_LANES-1:0] bank_lane_hit;
  logic     [        BANKS-1:0]                 bank_wr_en;
  logic     [        BANKS-1:0][    WORD_W-1:0] bank_wr_addr;
  logic     [        BANKS-1:0][    DESC_W-1:0] bank_wr_data;
  logic     [        BANKS-1:0]                 bank_rd_en;
  logic     [        BANKS-1:0][    WORD_W-1:0] bank_rd_addr;
  logic     [        BANKS-1:0][    DESC_W-1:0] bank_rd_data;

  // Head written in the cycle before it became the head
  logic                                         head_written;
  logic                                         bypass_q;
  tx_desc_t                                     bypass_desc_q;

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

  // Route each active lane to the bank of its entry behind the tail. A bank
  // compares its distance from the tail with the lane ranks, which keeps the
  // tail adder off the path from the ranks to the banks. A bank below the
  // tail's bank holds its entry in the next row.
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] distance;
      distance = BANK_W'(b) - tail_q[BANK_W-1:0];
      bank_wr_addr[b] = tail_q[PKT_TXQ_IDX_W-1:BANK_W] + WORD_W'(BANK_W'(b) < tail_q[BANK_W-1:0]);
      bank_wr_data[b] = '0;
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        bank_lane_hit[b][i] = port_txq_lane_en[i] && (lane_rank[i] == PKT_RANK_W'(distance));
        if (bank_lane_hit[b][i]) begin
          bank_wr_data[b] = lane_desc[i];
        end
      end
      bank_wr_en[b] = push && (bank_lane_hit[b] != '0);
    end
  end

  // Read the head and the entry behind it, so that either is ready after a pop
  assign head_next = head_q + PKT_TXQ_IDX_W'(1);
  assign several = count_q > (PKT_TXQ_IDX_W + 1)'(1);

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] distance;
      distance = BANK_W'(b) - head_q[BANK_W-1:0];
      bank_rd_addr[b] = head_q[PKT_TXQ_IDX_W-1:BANK_W] + WORD_W'(BANK_W'(b) < head_q[BANK_W-1:0]);
      bank_rd_en[b] = ((distance == '0) && txq_egr_valid) || ((distance == BANK_W'(1)) && several);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bmt_ram_1r1w #(
      .DEPTH (BANK_WORDS),
      .WIDTH (DESC_W)
    ) u_ram (
      .clk     (clk),
      .wr_en   (bank_wr_en[b]),
      .wr_addr (bank_wr_addr[b]),
      .wr_data (bank_wr_data[b]),
      .rd_en   (bank_rd_en[b]),
      .rd_addr (bank_rd_addr[b]),
      .rd_data (bank_rd_data[b])
    );
  end

  // Pick the descriptor of the lowest active lane, which lands at the tail
  always_comb begin
    first_desc = lane_desc[0];
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      if (port_txq_lane_en[i] && (lane_rank[i] == '0)) begin
        first_desc = lane_desc[i];
      end
    end
  end

  // Bypass the banks for one cycle when the next head is written now, because
  // a bank read in the cycle of its write returns the old word. The bank read
  // of the following cycle sees the write.
  assign head_written = push && ((count_q == '0)
                              || ((count_q == (PKT_TXQ_IDX_W + 1)'(1)) && egr_txq_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= head_written;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      bypass_desc_q <= first_desc;
    end
  end

  // Advance pointers and count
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
        head_q <= head_next;
      end
      count_q <= count_q + (push ? (PKT_TXQ_IDX_W + 1)'(push_count) : '0) - (PKT_TXQ_IDX_W + 1)'(egr_txq_pop);
    end
  end

  assign txq_port_free = (PKT_TXQ_IDX_W + 1)'(PKT_TXQ_DEPTH) - count_q;
  assign txq_egr_valid = count_q != '0;
  assign txq_egr_desc  = bypass_q ? bypass_desc_q : tx_desc_t'(bank_rd_data[head_q[BANK_W-1:0]]);

endmodule

// Tx queue against its mutant copy, with the descriptor compared while valid

module bmt_pkt_txq_miter
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 port_txq_valid,
  input pktq_op_e                             port_txq_op,
  input logic     [    SEQ_W-1:0]             port_txq_seq,
  input logic     [NUM_LANES-1:0]             port_txq_lane_en,
  input logic     [NUM_LANES-1:0][LANE_W-1:0] port_txq_word_a,
  input logic     [NUM_LANES-1:0][LANE_W-1:0] port_txq_word_b,
  input logic                                 egr_txq_pop
);

  localparam int unsigned BANKS = NUM_LANES;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_WORDS = PKT_TXQ_DEPTH / BANKS;

  logic [NUM_LANES:0][PKT_RANK_W-1:0] lane_rank;
  logic [PKT_TXQ_IDX_W:0]             gold_free;
  logic [PKT_TXQ_IDX_W:0]             gate_free;
  logic                               gold_valid;
  logic                               gate_valid;
  tx_desc_t                           gold_desc;
  tx_desc_t                           gate_desc;
  logic [BANKS-1:0]                   gold_read_q;
  logic                               initialized_q;

  initial initialized_q = 1'b0;

  assign lane_rank = pkt_lane_rank(port_txq_lane_en);

  bmt_pkt_txq u_gold (
    .clk                (clk),
    .rst_n              (rst_n),
    .port_txq_valid     (port_txq_valid),
    .port_txq_op        (port_txq_op),
    .port_txq_seq       (port_txq_seq),
    .port_txq_lane_en   (port_txq_lane_en),
    .port_txq_lane_rank (lane_rank),
    .port_txq_word_a    (port_txq_word_a),
    .port_txq_word_b    (port_txq_word_b),
    .txq_port_free      (gold_free),
    .txq_egr_valid      (gold_valid),
    .txq_egr_desc       (gold_desc),
    .egr_txq_pop        (egr_txq_pop)
  );

  bmt_pkt_txq_mutant u_gate (
    .clk                (clk),
    .rst_n              (rst_n),
    .port_txq_valid     (port_txq_valid),
    .port_txq_op        (port_txq_op),
    .port_txq_seq       (port_txq_seq),
    .port_txq_lane_en   (port_txq_lane_en),
    .port_txq_lane_rank (lane_rank),
    .port_txq_word_a    (port_txq_word_a),
    .port_txq_word_b    (port_txq_word_b),
    .txq_port_free      (gate_free),
    .txq_egr_valid      (gate_valid),
    .txq_egr_desc       (gate_desc),
    .egr_txq_pop        (egr_txq_pop)
  );

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  // Remember which banks the design read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gold_read_q <= '0;
    end else begin
      gold_read_q <= u_gold.bank_rd_en;
    end
  end

  // Start from reset, and drive the queue as the packet port does: the ranks
  // from the lane enables, a push only with room for all its lanes, and a pop
  // only of a valid head
  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (port_txq_valid && (port_txq_op == PKTQ_TXPUSH)) begin
      assume ((PKT_TXQ_IDX_W + 1)'(lane_rank[NUM_LANES]) <= gold_free);
    end
    if (egr_txq_pop) begin
      assume (gold_valid);
    end
  end

  // Power both copies up in the same state. The bank words, the bank outputs,
  // the staging and the bypass word have no reset, and the fault changes none
  // of them.
  always_comb begin
    if (!initialized_q) begin
      assume (u_gold.bypass_desc_q == u_gate.bypass_desc_q);
      assume (u_gold.seg_stage_q == u_gate.seg_stage_q);
      assume (u_gold.meta_stage_q == u_gate.meta_stage_q);
      assume (u_gold.bank_rd_data == u_gate.bank_rd_data);
    end
  end

  // Outputs as egress sees them
  always_comb begin
    if (initialized_q && rst_n) begin
      assert (gold_valid == gate_valid);
      assert (gold_free == gate_free);
      if (gold_valid) begin
        assert (gold_desc == gate_desc);
      end
    end
  end

  // Lemmas that close the induction: the same pointers, count, bypass and
  // staging, the same bank writes, read addresses that agree, a mutant that
  // reads every bank the design reads, and a design that read the head's
  // bank in the cycle before whenever the head is valid and not bypassed
  always_comb begin
    if (initialized_q && rst_n) begin
      assert (u_gold.head_q == u_gate.head_q);
      assert (u_gold.tail_q == u_gate.tail_q);
      assert (u_gold.count_q == u_gate.count_q);
      assert (u_gold.bypass_q == u_gate.bypass_q);
      assert (u_gold.bypass_desc_q == u_gate.bypass_desc_q);
      assert (u_gold.seg_stage_q == u_gate.seg_stage_q);
      assert (u_gold.meta_stage_q == u_gate.meta_stage_q);
      assert (u_gold.bank_wr_en == u_gate.bank_wr_en);
      assert (u_gold.bank_wr_addr == u_gate.bank_wr_addr);
      assert (u_gold.bank_wr_data == u_gate.bank_wr_data);
      assert (u_gold.bank_rd_addr == u_gate.bank_rd_addr);
      assert ((u_gold.bank_rd_en & ~u_gate.bank_rd_en) == '0);
      if (gold_valid && !u_gold.bypass_q) begin
        assert (gold_read_q[u_gold.head_q[BANK_W-1:0]]);
      end
    end
  end

  // Bank words that agree, and bank outputs that agree after a read of the design
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      if (initialized_q && rst_n && gold_read_q[bank]) begin
        assert (u_gold.bank_rd_data[bank] == u_gate.bank_rd_data[bank]);
      end
    end

    for (genvar word = 0; word < BANK_WORDS; word++) begin : g_word
      always_comb begin
        if (!initialized_q) begin
          assume (u_gold.g_bank[bank].u_ram.g_flops.mem_q[word]
                  == u_gate.g_bank[bank].u_ram.g_flops.mem_q[word]);
        end else if (rst_n) begin
          assert (u_gold.g_bank[bank].u_ram.g_flops.mem_q[word]
                  == u_gate.g_bank[bank].u_ram.g_flops.mem_q[word]);
        end
      end
    end
  end

endmodule

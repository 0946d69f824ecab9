// Ring releases in descriptor order and behind older accesses

module bmt_pkt_release_prop
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic         clk,
  input logic         rst_n,
  input logic         txq_egr_valid,
  input tx_desc_t     txq_egr_desc,
  input rx_lookup_t   rxq_egr_lookup,
  input logic         rxq_rel_present,
  input logic         rxq_rel_done,
  input rx_progress_t ing_egr_progress,
  input pkt_order_t   core_egr_order,
  input logic         ldm_egr_ready,
  input ldm_rsp_t     ldm_egr_rsp,
  input logic         asm_rd_pop
);

  localparam int unsigned QUEUE = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  logic                                   txq_pop;
  logic [PKT_FID_W-1:0]                   lookup_fid;
  logic [PKT_FID_W-1:0]                   release_fid;
  logic                                   release_valid;
  logic                                   ldm_valid;
  ldm_req_t                               ldm_req;
  logic                                   asm_valid;
  chunk_info_t                            asm_info;
  logic [VLEN-1:0]                        asm_data;
  logic                                   age_valid;
  logic [SEQ_W-1:0]                       age_seq;
  logic                                   busy;

  logic [QUEUE-1:0][PKT_FID_W-1:0]        fid_q;
  logic [QUEUE-1:0][SEQ_W-1:0]            seq_q;
  logic [QUEUE_W:0]                       head_q;
  logic [QUEUE_W:0]                       tail_q;
  logic                                   queued;
  logic                                   initialized_q;

  logic                                   rel_pending_unused;
  logic [PKT_FID_W-1:0]                   rel_frames_unused;

  initial initialized_q = 1'b0;

  bmt_pkt_egr_rd u_egr_rd (
    .clk              (clk),
    .rst_n            (rst_n),
    .txq_egr_valid    (txq_egr_valid),
    .txq_egr_desc     (txq_egr_desc),
    .egr_txq_pop      (txq_pop),
    .egr_rxq_fid      (lookup_fid),
    .rxq_egr_lookup   (rxq_egr_lookup),
    .rel_rxq_fid      (release_fid),
    .rxq_rel_present  (rxq_rel_present),
    .rxq_rel_done     (rxq_rel_done),
    .rel_rxq_release  (release_valid),
    .ing_egr_progress (ing_egr_progress),
    .core_egr_order   (core_egr_order),
    .egr_ldm_valid    (ldm_valid),
    .ldm_egr_ready    (ldm_egr_ready),
    .egr_ldm_req      (ldm_req),
    .ldm_egr_rsp      (ldm_egr_rsp),
    .rd_asm_valid     (asm_valid),
    .rd_asm_info      (asm_info),
    .rd_asm_data      (asm_data),
    .asm_rd_pop       (asm_rd_pop),
    .rd_age_valid     (age_valid),
    .rd_age_seq       (age_seq),
    .rd_rel_pending   (rel_pending_unused),
    .rd_rel_frames    (rel_frames_unused),
    .rd_busy          (busy)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
    if (asm_rd_pop) begin
      assume (asm_valid);
    end
  end

  // Queue every releasing descriptor as the tx queue hands it over
  assign queued = head_q != tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (txq_pop && txq_egr_desc.release_ring) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_valid) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (txq_pop && txq_egr_desc.release_ring) begin
      fid_q[tail_q[QUEUE_W-1:0]] <= txq_egr_desc.fid;
      seq_q[tail_q[QUEUE_W-1:0]] <= txq_egr_desc.seq;
    end
  end

  // Release the oldest queued frame only, once its frame is complete and every
  // older core access is performed
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert (3'(tail_q - head_q) <= 3'(PKT_RELEASES + 1));
      if (release_valid) begin
        assert (queued);
        assert (release_fid == fid_q[head_q[QUEUE_W-1:0]]);
        assert (!(core_egr_order.perform_valid
                  && seq_older(core_egr_order.perform_seq, seq_q[head_q[QUEUE_W-1:0]])));
        assert (!rxq_rel_present || rxq_rel_done);
      end
    end
  end

  // Show that the depth reaches two releases
  logic [1:0] releases_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releases_q <= '0;
    end else if (release_valid && releases_q != 2'd3) begin
      releases_q <= releases_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      cover (release_valid && releases_q == 2'd1);
    end
  end

endmodule

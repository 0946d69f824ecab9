// Packet port of the inline build

module bmt_pkt_port
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter int unsigned RING_BYTES = 131072,
  parameter bit          FCS_CHECK  = 1'b1
) (
  input logic clk,
  input logic rst_n,
  input logic core_rst_n,

  // Ingress stream
  input  logic [STREAM_DATA_W-1:0] rx_tdata,
  input  logic [STREAM_KEEP_W-1:0] rx_tkeep,
  input  logic                     rx_tlast,
  input  logic [STREAM_USER_W-1:0] rx_tuser,
  input  logic                     rx_tvalid,
  output logic                     rx_tready,

  // Egress stream
  output logic [STREAM_DATA_W-1:0] tx_tdata,
  output logic [STREAM_KEEP_W-1:0] tx_tkeep,
  output logic                     tx_tlast,
  output logic [STREAM_USER_W-1:0] tx_tuser,
  output logic                     tx_tvalid,
  input  logic                     tx_tready,

  // Queue instructions from the load-store unit
  input  logic       lsu_pkt_cmd_valid,
  output logic       pkt_lsu_cmd_ready,
  input  pktq_cmd_t  lsu_pkt_cmd,
  output pktq_rsp_t  pkt_lsu_rsp,
  input  pkt_order_t core_pkt_order,

  // Data memory: ring writes and egress reads
  output logic                       pkt_ldm_ing_valid,
  output logic     [DMEM_ADDR_W-1:0] pkt_ldm_ing_addr,
  output logic     [     VBYTES-1:0] pkt_ldm_ing_strb,
  output logic     [       VLEN-1:0] pkt_ldm_ing_data,
  output logic                       pkt_ldm_egr_valid,
  input  logic                       ldm_pkt_egr_ready,
  output ldm_req_t                   pkt_ldm_egr_req,
  input  ldm_rsp_t                   ldm_pkt_egr_rsp,

  // Ring progress for the load-store unit and the CRC reader
  output ring_state_t pkt_core_ring,
  output logic        pkt_core_busy,

  // Oldest tx descriptor age still compared with the core's ages
  output logic             pkt_core_age_valid,
  output logic [SEQ_W-1:0] pkt_core_age_seq,

  // Ring releases in egress frame order, read by the job DMA
  output pkt_release_t pkt_job_release
);

  // Core domain up, low during the core reset and the cycle after it
  logic                                           core_up_q;

  // Ingress
  logic                                           track_ing_valid;
  logic                                           ing_track_ready;
  rx_alloc_t                                      ing_rxq_alloc;
  rx_finish_t                                     ing_rxq_finish;
  rx_progress_t                                   ing_all_progress;
  logic                                           rxq_ing_full;
  logic                                           rxq_ing_held;
  logic         [DMEM_ADDR_W-1:0]                 rxq_ing_oldest;

  // Queues
  logic                                           cmd_take;
  logic                                           cmd_valid_q;
  pktq_cmd_t                                      cmd_q;
  logic                                           cmd_go;
  logic                                           cmd_rx;
  logic         [    NUM_LANES:0][PKT_RANK_W-1:0] cmd_rank;
  logic         [ PKT_RANK_W-1:0]                 cmd_lanes;
  logic         [  NUM_LANES-1:0][    LANE_W-1:0] rxq_port_data;
  logic         [PKT_TXQ_IDX_W:0]                 txq_port_free;
  logic                                           txq_egr_valid;
  tx_desc_t                                       txq_egr_desc;
  logic                                           egr_txq_pop;

  // Egress
  logic         [  PKT_FID_W-1:0]                 egr_rxq_fid;
  rx_lookup_t                                     rxq_egr_lookup;
  logic         [  PKT_FID_W-1:0]                 rel_rxq_fid;
  logic                                           rxq_rel_present;
  logic                                           rxq_rel_done;
  logic                                           rel_rxq_release;
  logic                                           rd_asm_valid;
  chunk_info_t                                    rd_asm_info;
  logic         [       VLEN-1:0]                 rd_asm_data;
  logic                                           rd_asm_more;
  logic                                           asm_rd_pop;
  logic                                           asm_track_valid;
  stream_beat_t                                   asm_track_beat;
  logic                                           track_asm_ready;
  logic                                           rd_busy;
  logic                                           ring_hold_q;
  logic                                           ring_hold;
  logic         [DMEM_ADDR_W-1:0]                 ring_free_end;
  logic                                           rd_age_valid;
  logic         [      SEQ_W-1:0]                 rd_age_seq;
  logic                                           asm_busy;
  logic                                           rd_rel_pending;
  logic         [  PKT_FID_W-1:0]                 rd_rel_frames;
  logic                                           rsp_valid_q;
  logic         [  LDM_TAG_W-1:0]                 rsp_tag_q;
  logic         [  NUM_LANES-1:0][    LANE_W-1:0] rsp_data_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_up_q <= 1'b0;
    end else begin
      core_up_q <= 1'b1;
    end
  end

  bmt_pkt_track u_track (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_track_up  (core_up_q),
    .rx_tvalid      (rx_tvalid),
    .rx_tlast       (rx_tlast),
    .rx_tready      (rx_tready),
    .track_ing_valid(track_ing_valid),
    .ing_track_ready(ing_track_ready),
    .asm_track_valid(asm_track_valid),
    .asm_track_beat (asm_track_beat),
    .track_asm_ready(track_asm_ready),
    .tx_tdata       (tx_tdata),
    .tx_tkeep       (tx_tkeep),
    .tx_tlast       (tx_tlast),
    .tx_tuser       (tx_tuser),
    .tx_tvalid      (tx_tvalid),
    .tx_tready      (tx_tready)
  );

  bmt_pkt_ingress #(
    .DMEM_BYTES(DMEM_BYTES),
    .RING_BYTES(RING_BYTES),
    .FCS_CHECK (FCS_CHECK)
  ) u_ingress (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .track_ing_valid (track_ing_valid),
    .ing_track_ready (ing_track_ready),
    .rx_tdata        (rx_tdata),
    .rx_tkeep        (rx_tkeep),
    .rx_tlast        (rx_tlast),
    .rx_tuser        (rx_tuser),
    .rxq_ing_full    (rxq_ing_full),
    .rxq_ing_held    (rxq_ing_held),
    .rxq_ing_oldest  (rxq_ing_oldest),
    .ing_rxq_alloc   (ing_rxq_alloc),
    .ing_rxq_finish  (ing_rxq_finish),
    .ing_all_progress(ing_all_progress),
    .ing_ldm_valid   (pkt_ldm_ing_valid),
    .ing_ldm_addr    (pkt_ldm_ing_addr),
    .ing_ldm_strb    (pkt_ldm_ing_strb),
    .ing_ldm_data    (pkt_ldm_ing_data)
  );

  // Register each queue instruction before it reaches the queues, so that the
  // lane ranks and the queue lookups start from flops. A push waits in the
  // register until the tx queue has room for all its lanes.
  assign pkt_lsu_cmd_ready = core_up_q && (!cmd_valid_q || cmd_go);
  assign cmd_take = lsu_pkt_cmd_valid && pkt_lsu_cmd_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_take || cmd_go) begin
      cmd_valid_q <= cmd_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_q    <= lsu_pkt_cmd;
      cmd_rank <= pkt_lane_rank(lsu_pkt_cmd.lane_en);
    end
  end

  assign cmd_lanes = cmd_rank[NUM_LANES];
  assign cmd_go = cmd_valid_q
                && ((cmd_q.op != PKTQ_TXPUSH) || ((PKT_TXQ_IDX_W + 1)'(cmd_lanes) <= txq_port_free));
  assign cmd_rx = (cmd_q.op == PKTQ_RXPOP) || (cmd_q.op == PKTQ_RXSTAT) || (cmd_q.op == PKTQ_RXMETA);

  bmt_pkt_rxq u_rxq (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .ing_rxq_alloc     (ing_rxq_alloc),
    .ing_rxq_finish    (ing_rxq_finish),
    .rxq_ing_full      (rxq_ing_full),
    .rxq_ing_held      (rxq_ing_held),
    .rxq_ing_oldest    (rxq_ing_oldest),
    .port_rxq_valid    (cmd_go && cmd_rx),
    .port_rxq_op       (cmd_q.op),
    .port_rxq_high     (cmd_q.high),
    .port_rxq_lane_en  (cmd_q.lane_en),
    .port_rxq_lane_rank(cmd_rank),
    .port_rxq_word     (cmd_q.word_a),
    .rxq_port_data     (rxq_port_data),
    .egr_rxq_fid       (egr_rxq_fid),
    .rxq_egr_lookup    (rxq_egr_lookup),
    .rel_rxq_fid       (rel_rxq_fid),
    .rxq_rel_present   (rxq_rel_present),
    .rxq_rel_done      (rxq_rel_done),
    .rel_rxq_release   (rel_rxq_release)
  );

  bmt_pkt_txq u_txq (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .port_txq_valid    (cmd_go && !cmd_rx),
    .port_txq_op       (cmd_q.op),
    .port_txq_seq      (cmd_q.seq),
    .port_txq_lane_en  (cmd_q.lane_en),
    .port_txq_lane_rank(cmd_rank),
    .port_txq_word_a   (cmd_q.word_a),
    .port_txq_word_b   (cmd_q.word_b),
    .txq_port_free     (txq_port_free),
    .txq_egr_valid     (txq_egr_valid),
    .txq_egr_desc      (txq_egr_desc),
    .egr_txq_pop       (egr_txq_pop)
  );

  // Answer every queue instruction in the cycle after it acts
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= cmd_go;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_go) begin
      rsp_tag_q  <= cmd_q.tag;
      rsp_data_q <= cmd_rx ? rxq_port_data : '0;
    end
  end

  assign pkt_lsu_rsp.valid = rsp_valid_q;
  assign pkt_lsu_rsp.tag   = rsp_tag_q;
  assign pkt_lsu_rsp.data  = rsp_data_q;

  bmt_pkt_egr_rd u_egr_rd (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .txq_egr_valid   (txq_egr_valid),
    .txq_egr_desc    (txq_egr_desc),
    .egr_txq_pop     (egr_txq_pop),
    .egr_rxq_fid     (egr_rxq_fid),
    .rxq_egr_lookup  (rxq_egr_lookup),
    .rel_rxq_fid     (rel_rxq_fid),
    .rxq_rel_present (rxq_rel_present),
    .rxq_rel_done    (rxq_rel_done),
    .rel_rxq_release (rel_rxq_release),
    .ing_egr_progress(ing_all_progress),
    .core_egr_order  (core_pkt_order),
    .egr_ldm_valid   (pkt_ldm_egr_valid),
    .ldm_egr_ready   (ldm_pkt_egr_ready),
    .egr_ldm_req     (pkt_ldm_egr_req),
    .ldm_egr_rsp     (ldm_pkt_egr_rsp),
    .rd_asm_valid    (rd_asm_valid),
    .rd_asm_info     (rd_asm_info),
    .rd_asm_data     (rd_asm_data),
    .rd_asm_more     (rd_asm_more),
    .asm_rd_pop      (asm_rd_pop),
    .rd_age_valid    (rd_age_valid),
    .rd_age_seq      (rd_age_seq),
    .rd_rel_pending  (rd_rel_pending),
    .rd_rel_frames   (rd_rel_frames),
    .rd_busy         (rd_busy)
  );

  bmt_pkt_egr_asm u_egr_asm (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .rd_asm_valid   (rd_asm_valid),
    .rd_asm_info    (rd_asm_info),
    .rd_asm_data    (rd_asm_data),
    .rd_asm_more    (rd_asm_more),
    .asm_rd_pop     (asm_rd_pop),
    .asm_track_valid(asm_track_valid),
    .asm_track_beat (asm_track_beat),
    .track_asm_ready(track_asm_ready),
    .asm_busy       (asm_busy)
  );

  // Unwritten ring bytes run from the write pointer to the start of the
  // oldest held frame; with no frame held nothing is unwritten
  assign ring_free_end = rxq_ing_held ? rxq_ing_oldest : ing_all_progress.wr_end[DMEM_ADDR_W-1:0];

  // While ingress holds off the next frame, its start may lie inside held
  // frames, so report the write pointer at the free end and no byte as
  // unwritten. Every frame that a program can name is complete then. The
  // hold is registered to keep the room compare off the readers' paths, and
  // drops with the first beat, before any program can name the frame.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_hold_q <= 1'b0;
    end else begin
      ring_hold_q <= rxq_ing_held && !ing_all_progress.open && !ing_track_ready;
    end
  end

  assign ring_hold = ring_hold_q && !ing_all_progress.open;

  assign pkt_core_ring.active = core_up_q;
  assign pkt_core_ring.wr_ptr = ring_hold ? ring_free_end : ing_all_progress.wr_end[DMEM_ADDR_W-1:0];
  assign pkt_core_ring.free_end = ring_free_end;

  assign pkt_core_busy = txq_egr_valid || rd_busy || asm_busy;

  // A release takes only a frame that is present
  assign pkt_job_release.pending        = rd_rel_pending;
  assign pkt_job_release.pending_frames = rd_rel_frames;
  assign pkt_job_release.take           = rel_rxq_release && rxq_rel_present;
  assign pkt_job_release.fid            = rel_rxq_fid;

  // Report the oldest push: released or being read, queued, or still waiting for room
  always_comb begin
    pkt_core_age_valid = 1'b1;
    if (rd_age_valid) begin
      pkt_core_age_seq = rd_age_seq;
    end else if (txq_egr_valid) begin
      pkt_core_age_seq = txq_egr_desc.seq;
    end else begin
      pkt_core_age_valid = cmd_valid_q && (cmd_q.op == PKTQ_TXPUSH);
      pkt_core_age_seq = cmd_q.seq;
    end
  end

endmodule

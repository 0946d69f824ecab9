// CRC reader requests every beat of a command once and in order

module bmt_ccu_reader_prop
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 4096,
  parameter int unsigned MAX_BEATS  = 3,
  parameter int unsigned MAX_COUNT  = 1,
  parameter int unsigned RSP_MAX    = 0,
  parameter int unsigned LIVE_BOUND = 8,
  localparam int unsigned BEAT_W = $clog2(MAX_BEATS + 1)
) (
  input logic clk,
  input logic rst_n,

  input logic                   push,
  input logic                   push_guard,
  input logic [DMEM_ADDR_W-1:0] push_start,
  input logic [    CCU_LEN_W:0] push_size,
  input logic [DMEM_ADDR_W-1:0] push_distance,
  input logic [CCU_COUNT_W-1:0] push_count,
  input ccu_info_t              push_info,
  input logic [      SEQ_W-1:0] push_seq,

  input logic              track_push,
  input logic [       2:0] track_block,
  input logic [BEAT_W-1:0] track_beat,

  input logic                 ldm_ccu_req_ready,
  input logic                 rsp_valid,
  input logic [LDM_TAG_W-1:0] rsp_tag,

  input logic                    lsu_ccu_pending_valid,
  input logic       [SEQ_W-1:0] lsu_ccu_pending_seq,
  input ring_state_t             periph_ccu_ring
);

  localparam int unsigned SUM_W = DMEM_ADDR_W + 4;
  localparam int unsigned OWED_W = $clog2(CCU_CMDQ_DEPTH * MAX_COUNT * MAX_BEATS + 1) + 1;
  localparam int unsigned RING_W = $clog2(DMEM_BYTES / 2);
  localparam int unsigned IDLE_W = $clog2(LIVE_BOUND + 1) + 1;
  localparam int unsigned AGE_W = $clog2(RSP_MAX + 2);
  localparam int unsigned IDX_W = CCU_CMDQ_IDX_W;

  // Queue and reader outputs
  ccu_cmd_t      [CCU_CMDQ_DEPTH-1:0] cmdq_rd_entry;
  logic          [         IDX_W:0] cmdq_rd_wr_ptr;
  logic          [         IDX_W:0] cmdq_all_count;
  logic          [CCU_CMDQ_DEPTH-1:0] cmdq_all_valid;
  engine_range_t [CCU_CMDQ_DEPTH-1:0] cmdq_lsu_unread;
  logic                               rd_cmdq_advance;
  logic          [         IDX_W-1:0] rd_cmdq_advance_idx;
  logic                               rd_cmdq_advance_block;
  logic          [   DMEM_ADDR_W-1:0] rd_cmdq_next_start;
  logic                               rd_cmdq_release;
  logic          [         IDX_W-1:0] rd_cmdq_release_idx;
  logic                               rd_cmdq_null_release;
  logic          [         IDX_W-1:0] rd_cmdq_null_idx;
  logic                               ccu_ldm_req_valid;
  ldm_req_t                           ccu_ldm_req;
  ldm_rsp_t                           ldm_ccu_rsp;
  logic                               rd_prep_valid_d1;
  logic          [   CCU_BLOCK_W-1:0] rd_prep_data_d1;
  ccu_blk_meta_t                      rd_prep_meta_d1;
  logic                               rd_all_busy;

  // Pushed command
  ccu_cmd_t                 push_cmd;
  logic     [   SUM_W-1:0] push_end;
  logic     [  BEAT_W-1:0] push_block_beats;
  logic     [  OWED_W-1:0] push_beats;
  logic                    push_live;
  logic                    accept;

  // Beat count, tracked beat and queue order
  logic [OWED_W-1:0] owed_q;
  logic              track_set_q;
  logic              track_wait_q;
  logic              track_null_q;
  logic              track_last_q;
  logic              track_block_end_q;
  logic              track_follows_q;
  logic [ IDX_W-1:0] track_idx_q;
  logic [OWED_W-1:0] track_ahead_q;
  logic [ SUM_W-1:0] track_addr_q;
  logic [ SUM_W-1:0] track_next_q;
  logic [       2:0] track_block_q;
  logic [BEAT_W-1:0] track_beat_q;
  logic              track_here;
  logic [ SUM_W-1:0] track_start;
  logic [ IDX_W-1:0] head_q;
  logic [   IDX_W:0] queued_q;
  logic [       1:0] release_count;

  // Memory answers and idle count
  logic [CCU_ROB_DEPTH-1:0]            open_q;
  logic [CCU_ROB_DEPTH-1:0][AGE_W-1:0] age_q;
  logic                                free;
  logic                                free_q;
  logic                                accept_q;
  logic [       IDLE_W-1:0]            idle_q;
  logic                                initialized_q;

  initial initialized_q = 1'b0;

  // Build the queue entry of a command as EX1 does. A CRC carries its seed
  // where a guard command carries its distance.
  always_comb begin
    push_cmd               = '0;
    push_cmd.info          = push_info;
    push_cmd.info.guard    = push_guard;
    push_cmd.info.cmd_last = 1'b1;
    push_cmd.seq           = push_seq;
    push_cmd.lo            = push_start;
    push_cmd.len           = push_size;
    push_cmd.distance      = push_distance;
    push_cmd.element_last  = CCU_ELEMENT_W'(push_count - 1'b1);
  end

  assign push_end         = SUM_W'(push_start) + SUM_W'(push_count - 1'b1) * SUM_W'(push_distance)
                            + SUM_W'(push_size);
  assign push_block_beats = BEAT_W'((push_size + (CCU_LEN_W + 1)'(CCU_BLOCK_BYTES - 1)) >> 6);
  assign push_beats       = OWED_W'(push_count) * OWED_W'(push_block_beats);
  assign push_live        = push && rst_n;
  assign ldm_ccu_rsp      = '{valid: rsp_valid, tag: rsp_tag, rdata: '0};

  bmt_ccu_cmdq u_cmdq (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ex1_cmdq_push       (push),
    .ex1_cmdq_cmd        (push_cmd),
    .ex1_cmdq_end        ((DMEM_ADDR_W + 1)'(push_end)),
    .rd_cmdq_advance     (rd_cmdq_advance),
    .rd_cmdq_advance_idx (rd_cmdq_advance_idx),
    .rd_cmdq_advance_block(rd_cmdq_advance_block),
    .rd_cmdq_next_start  (rd_cmdq_next_start),
    .rd_cmdq_release     (rd_cmdq_release),
    .rd_cmdq_release_idx (rd_cmdq_release_idx),
    .rd_cmdq_null_release(rd_cmdq_null_release),
    .rd_cmdq_null_idx    (rd_cmdq_null_idx),
    .cmdq_rd_entry       (cmdq_rd_entry),
    .cmdq_rd_wr_ptr      (cmdq_rd_wr_ptr),
    .cmdq_all_count      (cmdq_all_count),
    .cmdq_all_valid      (cmdq_all_valid),
    .cmdq_lsu_unread     (cmdq_lsu_unread)
  );

  bmt_ccu_reader #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_reader (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmdq_rd_entry        (cmdq_rd_entry),
    .cmdq_rd_wr_ptr       (cmdq_rd_wr_ptr),
    .rd_cmdq_advance      (rd_cmdq_advance),
    .rd_cmdq_advance_idx  (rd_cmdq_advance_idx),
    .rd_cmdq_advance_block(rd_cmdq_advance_block),
    .rd_cmdq_next_start   (rd_cmdq_next_start),
    .rd_cmdq_release      (rd_cmdq_release),
    .rd_cmdq_release_idx  (rd_cmdq_release_idx),
    .rd_cmdq_null_release (rd_cmdq_null_release),
    .rd_cmdq_null_idx     (rd_cmdq_null_idx),
    .ccu_ldm_req_valid    (ccu_ldm_req_valid),
    .ldm_ccu_req_ready    (ldm_ccu_req_ready),
    .ccu_ldm_req          (ccu_ldm_req),
    .ldm_ccu_rsp          (ldm_ccu_rsp),
    .lsu_ccu_pending_valid(lsu_ccu_pending_valid),
    .lsu_ccu_pending_seq  (lsu_ccu_pending_seq),
    .periph_ccu_ring      (periph_ccu_ring),
    .rd_prep_valid_d1     (rd_prep_valid_d1),
    .rd_prep_data_d1      (rd_prep_data_d1),
    .rd_prep_meta_d1      (rd_prep_meta_d1),
    .rd_all_busy          (rd_all_busy)
  );

  assign accept = ccu_ldm_req_valid && ldm_ccu_req_ready;

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  // Push only what EX1 queues: a command that passed its fault checks, while
  // the queue has room, with blocks of at most MAX_BEATS beats. The distance
  // of a CRC or of a one-block guard command is free, because EX1 keeps only
  // its low bits.
  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
    if (push) begin
      assume (cmdq_all_count < (IDX_W + 1)'(CCU_CMDQ_DEPTH));
      assume (push_size <= (CCU_LEN_W + 1)'(MAX_BEATS * CCU_BLOCK_BYTES));
      assume (push_end <= SUM_W'(DMEM_BYTES));
      if (push_guard) begin
        assume ((push_count != '0) && (push_count <= CCU_COUNT_W'(MAX_COUNT)));
        assume (push_size != '0);
        if (push_count != CCU_COUNT_W'(1)) begin
          assume (push_distance >= DMEM_ADDR_W'(push_size));
          assume (push_distance < DMEM_ADDR_W'(DMEM_BYTES));
        end
      end else begin
        assume (push_count == CCU_COUNT_W'(1));
      end
    end
  end

  // Answer only open reads, each within RSP_MAX cycles when that is set
  always_comb begin
    if (rsp_valid) begin
      assume (open_q[rsp_tag]);
    end
    if (RSP_MAX != 0) begin
      for (int t = 0; t < CCU_ROB_DEPTH; t++) begin
        if (open_q[t] && (age_q[t] == AGE_W'(RSP_MAX - 1))) begin
          assume (rsp_valid && (rsp_tag == LDM_TAG_W'(t)));
        end
      end
    end
  end

  // Follow open reads
  for (genvar t = 0; t < CCU_ROB_DEPTH; t++) begin : g_open
    logic accept_here;
    logic answer_here;

    assign accept_here = accept && (ccu_ldm_req.tag == LDM_TAG_W'(t));
    assign answer_here = rsp_valid && (rsp_tag == LDM_TAG_W'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[t] <= 1'b0;
        age_q[t]  <= '0;
      end else begin
        if (accept_here || answer_here) begin
          open_q[t] <= accept_here;
        end
        age_q[t] <= accept_here ? '0 : (open_q[t] ? age_q[t] + 1'b1 : age_q[t]);
      end
    end
  end

  // Count the beats pushed and not yet requested
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (push_live ? push_beats : '0) - OWED_W'(accept);
    end
  end

  // Pick one beat, or one empty command, at its push. Its place in the stream
  // is the number of beats still owed ahead of it.
  assign track_here  = track_wait_q && accept && (track_ahead_q == '0);
  assign track_start = SUM_W'(push_start) + SUM_W'(track_block) * SUM_W'(push_distance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_set_q   <= 1'b0;
      track_wait_q  <= 1'b0;
      track_null_q  <= 1'b0;
      track_last_q  <= 1'b0;
      track_block_end_q <= 1'b0;
      track_follows_q <= 1'b0;
      track_idx_q   <= '0;
      track_ahead_q <= '0;
      track_addr_q  <= '0;
      track_next_q  <= '0;
      track_block_q <= '0;
      track_beat_q  <= '0;
    end else if (push_live && track_push && !track_set_q) begin
      track_set_q   <= 1'b1;
      track_null_q  <= push_beats == '0;
      track_wait_q  <= (push_beats == '0)
          || ((CCU_COUNT_W'(track_block) < push_count) && (track_beat < push_block_beats));
      track_last_q  <= (CCU_COUNT_W'(track_block) == push_count - 1'b1)
          && (track_beat == push_block_beats - 1'b1);
      track_block_end_q <= track_beat == push_block_beats - 1'b1;
      track_follows_q <= (track_block != '0) || (track_beat != '0);
      track_idx_q   <= cmdq_rd_wr_ptr[IDX_W-1:0];
      track_ahead_q <= owed_q - OWED_W'(accept) + ((push_beats == '0) ? '0
          : OWED_W'(track_block) * OWED_W'(push_block_beats) + OWED_W'(track_beat));
      track_addr_q  <= track_start + (SUM_W'(track_beat) << 6);
      track_next_q  <= track_start + SUM_W'(push_distance);
      track_block_q <= track_block;
      track_beat_q  <= track_beat;
    end else if (track_wait_q) begin
      if (track_null_q) begin
        if (rd_cmdq_null_release && (rd_cmdq_null_idx == track_idx_q)) begin
          track_wait_q <= 1'b0;
        end
      end else if (track_here) begin
        track_wait_q <= 1'b0;
      end
      if (accept && (track_ahead_q != '0)) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  // Follow the oldest queued command
  assign release_count = 2'(rd_cmdq_release) + 2'(rd_cmdq_null_release);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      queued_q <= '0;
    end else begin
      head_q   <= head_q + IDX_W'(release_count);
      queued_q <= queued_q + (IDX_W + 1)'(push_live) - (IDX_W + 1)'(release_count);
    end
  end

  // Count cycles in which the environment holds nothing and no owed beat is
  // requested. Cycles in which it holds something keep the count.
  assign free = ldm_ccu_req_ready && !lsu_ccu_pending_valid
      && (!periph_ccu_ring.active
          || (RING_W'(periph_ccu_ring.free_end) == RING_W'(periph_ccu_ring.wr_ptr)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q   <= 1'b0;
      accept_q <= 1'b0;
    end else begin
      free_q   <= free;
      accept_q <= accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (accept || (owed_q == '0)) begin
      idle_q <= '0;
    end else if (free && (idle_q != '1)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // Requests: beats owed only, the tracked one at its address with its
  // command's queue entry, no tag reused while open
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      if (ccu_ldm_req_valid) begin
        assert (ccu_ldm_req.kind == LDM_BLOCK);
        assert (!ccu_ldm_req.write);
      end
      if (accept) begin
        assert (owed_q != '0);
        assert (!open_q[ccu_ldm_req.tag]);
      end
      if (track_here) begin
        assert (!track_null_q);
        assert (ccu_ldm_req.addr == DMEM_ADDR_W'(track_addr_q));
        assert (rd_cmdq_advance && (rd_cmdq_advance_idx == track_idx_q));
        assert (rd_cmdq_release == track_last_q);
        assert (rd_cmdq_advance_block == (track_block_end_q && !track_last_q));
        if (rd_cmdq_advance_block) begin
          assert (rd_cmdq_next_start == DMEM_ADDR_W'(track_next_q));
        end
      end
      if (track_wait_q && !track_here && rd_cmdq_release) begin
        assert (rd_cmdq_release_idx != track_idx_q);
      end
      if (track_wait_q && !track_null_q && rd_cmdq_null_release) begin
        assert (rd_cmdq_null_idx != track_idx_q);
      end
      if (track_wait_q && track_null_q && rd_cmdq_null_release
          && (rd_cmdq_null_idx == track_idx_q)) begin
        assert (track_ahead_q == OWED_W'(accept));
      end
      if (track_wait_q && track_null_q && accept) begin
        assert (track_ahead_q != '0);
      end
    end
  end

  // Queue order: the oldest command leaves first, an empty one behind it
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert ((IDX_W + 1)'(release_count) <= queued_q);
      if (rd_cmdq_release) begin
        assert (rd_cmdq_release_idx == head_q);
      end
      if (rd_cmdq_null_release) begin
        assert (rd_cmdq_null_idx == head_q + IDX_W'(rd_cmdq_release));
      end
    end
  end

  // Bounded liveness while reads are answered in time, and a beat of a
  // command, the first of a later block included, right behind the one before
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n && (RSP_MAX != 0)) begin
      assert (idle_q < IDLE_W'(LIVE_BOUND));
      if (track_wait_q && !track_null_q && (track_ahead_q == '0) && track_follows_q && accept_q
          && free_q && free) begin
        assert (accept);
      end
    end
  end

  // Reach the last beat of a full queue, the last block's first beat right
  // behind the block before, a null command behind beats, a block held for the
  // ring and for an older store, and a full reorder buffer
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      cover (track_here && (track_block_q == 3'(MAX_COUNT - 1)) && (track_beat_q == '0)
             && accept_q);
      cover (track_here && track_last_q && (track_addr_q[5:0] != '0) && (queued_q == 3'd4));
      cover (track_here && (track_beat_q == BEAT_W'(MAX_BEATS - 1)) && (track_addr_q[5:0] != '0));
      cover (track_wait_q && track_null_q && rd_cmdq_null_release && accept);
      cover (u_reader.chk_valid_q && u_reader.chk_ring_wait && ldm_ccu_req_ready);
      cover (u_reader.chk_valid_q && !u_reader.chk_order_ok && ldm_ccu_req_ready);
      cover (u_reader.chk_valid_q && !u_reader.rob_room && track_wait_q);
    end
  end

endmodule

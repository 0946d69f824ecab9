// Result writes and completion entries

module bmt_job_result
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input  logic                       clk,
  input  logic                       core_rst_n,

  // Egress stream of the port
  input  logic [STREAM_DATA_W-1:0]   pkt_result_tdata,
  input  logic [STREAM_KEEP_W-1:0]   pkt_result_tkeep,
  input  logic                       pkt_result_tlast,
  input  logic [STREAM_USER_W-1:0]   pkt_result_tuser,
  input  logic                       pkt_result_tvalid,
  output logic                       result_pkt_tready,

  // Slots
  output logic [JOB_SLOT_W-1:0]      result_slots_slot,
  output logic [JOB_GEN_W-1:0]       result_slots_gen,
  input  logic                       slots_result_valid,
  input  job_slot_t                  slots_result_entry,
  input  logic                       slots_result_err,
  output logic                       result_slots_claim,
  output logic                       result_slots_free,

  // Release order
  output logic                       result_order_first,
  input  logic                       order_result_hold,
  input  logic                       order_result_cpl_valid,
  output logic                       result_order_cpl_ready,
  input  job_cpl_t                   order_result_cpl,

  // Jobs that did not run
  input  logic                       fetch_result_skip_valid,
  output logic                       result_fetch_skip_ready,
  input  job_cpl_t                   fetch_result_skip,

  // Completion ring
  input  logic [JOB_BEAT_ADDR_W-1:0] regs_all_cq_base,
  input  logic [JOB_SIZE_W-1:0]      regs_all_cq_size,
  input  logic [JOB_IDX_W-1:0]       regs_result_cq_head,
  output logic [JOB_IDX_W-1:0]       result_regs_cq_tail,
  output logic                       result_host_done,
  output logic [JST_NUM-1:0]         result_regs_sticky_set,

  // Memory master writes
  output logic                       job_mem_awvalid,
  input  logic                       mem_job_awready,
  output logic [MEM_ID_W-1:0]        job_mem_awid,
  output logic [MEM_ADDR_W-1:0]      job_mem_awaddr,
  output logic [7:0]                 job_mem_awlen,
  output logic [MEM_DATA_W-1:0]      job_mem_wdata,
  output logic [MEM_DATA_W/8-1:0]    job_mem_wstrb,
  output logic                       job_mem_wlast,
  output logic                       job_mem_wvalid,
  input  logic                       mem_job_wready,
  input  logic                       mem_job_bvalid,
  input  logic [MEM_ID_W-1:0]        mem_job_bid,
  input  logic [1:0]                 mem_job_bresp,

  output logic                       result_all_busy
);

  localparam int unsigned POS_W = 9;
  localparam int unsigned RES_CNT_W = JOB_CPL_CNT_W;
  localparam int unsigned CPL_BEAT_DEPTH = 4;

  // Input register
  logic                       in_valid_q;
  logic [STREAM_DATA_W-1:0]   in_data_q;
  logic [STREAM_KEEP_W-1:0]   in_keep_q;
  logic                       in_last_q;
  logic [STREAM_USER_W-1:0]   in_user_q;
  logic                       in_go;

  // Frame state
  logic                       first_q;
  logic                       frame_valid_q;
  logic [JOB_SLOT_W-1:0]      frame_slot_q;
  job_slot_t                  frame_entry_q;
  logic [STREAM_USER_W-1:0]   frame_meta_q;
  logic                       frame_over_q;
  logic [POS_W-1:0]           pos_q;
  logic [JOB_BEAT_ADDR_W-1:0] addr_q;
  logic                       open_q;
  logic [JOB_BEAT_ADDR_W-1:0] open_beat_q;
  logic [4:0]                 open_count_q;

  // Current beat
  logic                       cur_valid;
  job_slot_t                  cur_entry;
  logic [STREAM_USER_W-1:0]   cur_meta;
  logic [JOB_BEAT_ADDR_W-1:0] cur_addr;
  logic [16:0]                room;
  logic                       in_buffer;
  logic [STREAM_KEEP_W-1:0]   allowed;
  logic [STREAM_KEEP_W-1:0]   keep_written;
  logic                       over_now;
  logic                       write_beat;
  logic                       last_written;
  logic [4:0]                 count_after;
  logic                       close_burst;
  logic                       frame_end;
  logic                       awq_push;
  job_awq_t                   awq_in;
  logic [6:0]                 keep_bytes;
  logic [16:0]                sent_bytes;
  logic [16:0]                written_bytes;

  // Queues
  logic                       wdata_ready;
  logic                       wdata_valid;
  job_wbeat_t                 wdata_in;
  job_wbeat_t                 wdata_head;
  logic                       wdata_pop;
  logic                       awq_ready;
  logic                       awq_valid;
  job_awq_t                   awq_head;
  logic                       awq_pop;
  logic                       bq_ready;
  logic                       bq_valid;
  job_bq_t                    bq_in;
  job_bq_t                    bq_head;
  logic                       bq_push;
  logic                       bq_pop;
  logic                       cpl_ready;
  logic                       cpl_valid;
  job_cpl_t                   cpl_in;
  job_cpl_t                   cpl_head;
  logic                       cpl_push;
  logic                       cpl_pop;
  logic                       worder_ready;
  logic                       worder_valid;
  job_worder_t                worder_in;
  job_worder_t                worder_head;
  logic                       worder_pop;
  logic                       cbeat_ready;
  logic                       cbeat_valid;
  job_cpl_beat_t              cbeat_in;
  job_cpl_beat_t              cbeat_head;
  logic                       cbeat_pop;

  // Completion reservations
  logic [RES_CNT_W-1:0]       reserved_q;
  logic                       reserve_ok;
  logic                       marker_reserve;
  logic                       skip_take;
  logic                       skip_free;
  logic                       end_free;
  logic                       end_take;
  logic                       b_closes;

  // Write issue
  logic                       aw_load;
  logic                       aw_valid_q;
  logic [MEM_ID_W-1:0]        aw_id_q;
  logic [JOB_BEAT_ADDR_W-1:0] aw_beat_q;
  logic [3:0]                 aw_len_q;
  logic                       burst_issue;
  logic                       marker_direct;
  logic                       cpl_want;
  logic                       cpl_issue;
  logic                       cpl_drop;
  logic                       prefer_cpl_q;
  logic [16:0]                cq_entries;
  logic [JOB_IDX_W-1:0]       cq_mask;
  logic [JOB_IDX_W-1:0]       cq_issue_q;
  logic [JOB_IDX_W-1:0]       cq_tail_q;
  logic [JOB_IDX_W-1:0]       cq_pos;
  logic                       cq_full;

  // Responses
  logic                       b_result;
  logic                       b_cpl;
  logic                       b_error;
  logic                       wr_error_q;
  logic                       done_q;
  logic [JST_NUM-1:0]         sticky_q;
  logic [JST_NUM-1:0]         sticky_next;

  // Write data
  logic [3:0]                 w_count_q;
  logic                       w_from_cpl;
  logic                       w_take;
  logic [127:0]               cpl_bits;
  logic                       result_unused;

  // Register the egress beat
  assign result_pkt_tready = !in_valid_q || in_go;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_valid_q <= 1'b0;
    end else if (result_pkt_tready) begin
      in_valid_q <= pkt_result_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_pkt_tready && pkt_result_tvalid) begin
      in_data_q <= pkt_result_tdata;
      in_keep_q <= pkt_result_tkeep;
      in_last_q <= pkt_result_tlast;
      in_user_q <= pkt_result_tuser;
    end
  end

  // Name the job from the first beat's metadata
  assign result_slots_slot = first_q ? in_user_q[JOB_META_SLOT_LSB+:JOB_SLOT_W] : frame_slot_q;
  assign result_slots_gen = in_user_q[JOB_META_GEN_LSB+:JOB_GEN_W];
  assign cur_valid = first_q ? slots_result_valid : frame_valid_q;
  assign cur_entry = first_q ? slots_result_entry : frame_entry_q;
  // Read bit 0 of a one-beat frame as zero, because it carries the error flag there
  assign cur_meta = first_q ? {in_user_q[STREAM_USER_W-1:1], in_user_q[0] && !in_last_q}
                            : frame_meta_q;
  assign cur_addr = first_q ? slots_result_entry.res_beat : addr_q;

  // Cut the beat at the end of the result buffer
  assign room = {3'd0, cur_entry.res_size} - {2'd0, pos_q, 6'd0};
  assign in_buffer = !room[16] && (room != '0);
  always_comb begin
    allowed = '1;
    if (!in_buffer) begin
      allowed = '0;
    end else if (room < 17'd64) begin
      allowed = (STREAM_KEEP_W'(1) << room[5:0]) - 1'b1;
    end
  end
  assign keep_written = in_keep_q & allowed;
  assign over_now = (in_keep_q & ~allowed) != '0;
  assign write_beat = in_valid_q && cur_valid && in_buffer;
  assign last_written = in_last_q || (room <= 17'd64);
  assign frame_end = in_valid_q && in_last_q;

  // Close a burst at 16 beats or at a 1 KB boundary while more beats follow. The last
  // burst of a frame stays open until tlast, so that its response comes after every
  // earlier one and can carry the completion.
  assign count_after = (open_q ? open_count_q : 5'd0) + 5'd1;
  assign close_burst = (write_beat && !last_written
                        && ((count_after == 5'd16) || (cur_addr[3:0] == 4'hF)))
                       || (frame_end && (open_q || write_beat));

  // Count the bytes of the frame from the contiguous keep of its last beat
  always_comb begin
    keep_bytes = '0;
    for (int b = 0; b < STREAM_KEEP_W; b++) begin
      if (in_keep_q[b]) begin
        keep_bytes = 7'(b + 1);
      end
    end
  end
  assign sent_bytes = {2'd0, pos_q, 6'd0} + 17'(keep_bytes);
  assign written_bytes = (sent_bytes < {3'd0, cur_entry.res_size}) ? sent_bytes
                                                                   : {3'd0, cur_entry.res_size};

  // Queue the burst and the completion it closes
  assign awq_in.burst = close_burst;
  assign awq_in.beat = open_q ? open_beat_q : cur_addr;
  assign awq_in.len = 4'((write_beat ? count_after : open_count_q) - 5'd1);
  assign awq_in.closes = frame_end && cur_valid;
  assign awq_in.cpl.meta = cur_meta;
  assign awq_in.cpl.index = cur_entry.index;
  assign awq_in.cpl.length = written_bytes[JOB_IDX_W-1:0];
  always_comb begin
    awq_in.cpl.status = '0;
    awq_in.cpl.status[CPL_READ_ERROR] = slots_result_err;
    awq_in.cpl.status[CPL_OVERFLOW] = frame_over_q || over_now;
    awq_in.cpl.status[CPL_FLAGGED] = in_user_q[0];
  end
  assign awq_push = in_valid_q && (close_burst || awq_in.closes);
  assign marker_reserve = in_valid_q && awq_in.closes;
  assign reserve_ok = reserved_q < RES_CNT_W'(JOB_CPL_DEPTH);

  // Wait for room of every kind whatever the beat needs, so that the egress ready does
  // not hang on the slot lookup and the buffer compare. A first beat also waits for the
  // releases queued ahead of its descriptor.
  assign in_go = in_valid_q && wdata_ready && awq_ready && reserve_ok
                 && !(first_q && order_result_hold);
  assign result_order_first = in_go && first_q;
  assign result_slots_claim = in_go && first_q && slots_result_valid;

  assign wdata_in.data = in_data_q;
  assign wdata_in.strb = keep_written;

  // Follow the frame
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      first_q <= 1'b1;
      frame_valid_q <= 1'b0;
      frame_slot_q <= '0;
      frame_entry_q <= '0;
      frame_meta_q <= '0;
      frame_over_q <= 1'b0;
      pos_q <= '0;
      addr_q <= '0;
      open_q <= 1'b0;
      open_beat_q <= '0;
      open_count_q <= '0;
    end else if (in_go) begin
      first_q <= in_last_q;
      frame_valid_q <= cur_valid;
      frame_slot_q <= result_slots_slot;
      frame_entry_q <= cur_entry;
      frame_meta_q <= cur_meta;
      frame_over_q <= !in_last_q && (frame_over_q || over_now);
      pos_q <= in_last_q ? '0 : pos_q + 1'b1;
      addr_q <= cur_addr + 1'b1;
      if (close_burst) begin
        open_q <= 1'b0;
        open_count_q <= '0;
      end else if (write_beat) begin
        open_q <= 1'b1;
        open_count_q <= count_after;
      end
      if (write_beat && !open_q) begin
        open_beat_q <= cur_addr;
      end
    end
  end

  assign result_slots_free = in_go && frame_end && cur_valid;

  bmt_fifo_ram #(
    .WIDTH ($bits(job_wbeat_t)),
    .DEPTH (JOB_WDATA_DEPTH)
  ) u_wdata_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (in_go && write_beat),
    .in_ready  (wdata_ready),
    .in_data   (wdata_in),
    .out_valid (wdata_valid),
    .out_ready (wdata_pop),
    .out_data  (wdata_head)
  );

  bmt_fifo #(
    .WIDTH ($bits(job_awq_t)),
    .DEPTH (JOB_AWQ_DEPTH)
  ) u_awq_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (in_go && awq_push),
    .in_ready  (awq_ready),
    .in_data   (awq_in),
    .out_valid (awq_valid),
    .out_ready (awq_pop),
    .out_data  (awq_head)
  );

  // Reserve room in the completion queue for every completion on its way
  assign end_free = reserve_ok && !(in_go && marker_reserve) && !b_closes && !marker_direct;
  assign end_take = order_result_cpl_valid && end_free;
  assign result_order_cpl_ready = end_free;
  assign skip_free = end_free && !order_result_cpl_valid;
  assign skip_take = fetch_result_skip_valid && skip_free;
  assign result_fetch_skip_ready = skip_free;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + RES_CNT_W'((in_go && marker_reserve) || end_take || skip_take)
                    - RES_CNT_W'(cpl_pop);
    end
  end

  // Issue result bursts and completion writes through one address register
  assign aw_load = !aw_valid_q || mem_job_awready;
  assign cq_entries = 17'd1 << regs_all_cq_size;
  assign cq_mask = JOB_IDX_W'(cq_entries - 17'd1);
  assign cq_pos = cq_issue_q & cq_mask;
  assign cq_full = {1'b0, cq_issue_q - regs_result_cq_head} >= cq_entries;

  assign cpl_want = cpl_valid && !cq_full && worder_ready && cbeat_ready
                    && ((cq_issue_q - cq_tail_q) < JOB_IDX_W'(JOB_CPL_WRITES));
  assign cpl_drop = cpl_valid && cq_full;
  assign burst_issue = aw_load && awq_valid && awq_head.burst && worder_ready && bq_ready
                       && !(cpl_want && prefer_cpl_q);
  assign cpl_issue = aw_load && cpl_want && !burst_issue;
  assign cpl_pop = cpl_issue || cpl_drop;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_beat_q <= '0;
      aw_len_q <= '0;
      prefer_cpl_q <= 1'b0;
      cq_issue_q <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= burst_issue || cpl_issue;
        // Pick the burst or the completion by a select. The two exclude each
        // other, and an if chain on them leaves an x default in the equivalence
        // reference.
        if (burst_issue || cpl_issue) begin
          aw_id_q <= burst_issue ? JOB_ID_RESULT : JOB_ID_CPL;
          aw_beat_q <= burst_issue ? awq_head.beat
                                   : regs_all_cq_base + JOB_BEAT_ADDR_W'(cq_pos[JOB_IDX_W-1:2]);
          aw_len_q <= burst_issue ? awq_head.len : '0;
          prefer_cpl_q <= burst_issue;
        end
      end
      if (cpl_issue) begin
        cq_issue_q <= cq_issue_q + 1'b1;
      end
    end
  end

  assign job_mem_awvalid = aw_valid_q;
  assign job_mem_awid = aw_id_q;
  assign job_mem_awaddr = {aw_beat_q, 6'd0};
  assign job_mem_awlen = {4'd0, aw_len_q};

  // A completion with no burst goes straight to the completion queue
  assign marker_direct = awq_valid && !awq_head.burst && !b_closes;
  assign awq_pop = burst_issue || marker_direct;
  assign bq_push = burst_issue;

  // Keep only what the response needs
  assign bq_in.closes = awq_head.closes;
  assign bq_in.cpl = awq_head.cpl;

  bmt_fifo_ram #(
    .WIDTH ($bits(job_bq_t)),
    .DEPTH (JOB_BQ_DEPTH)
  ) u_bq_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (bq_push),
    .in_ready  (bq_ready),
    .in_data   (bq_in),
    .out_valid (bq_valid),
    .out_ready (bq_pop),
    .out_data  (bq_head)
  );

  // Take write responses; the owner of each ID answers in order
  assign b_result = mem_job_bvalid && (mem_job_bid == JOB_ID_RESULT);
  assign b_cpl = mem_job_bvalid && (mem_job_bid == JOB_ID_CPL);
  assign b_error = mem_job_bresp[1];
  assign bq_pop = b_result;
  assign b_closes = b_result && bq_head.closes;

  always_comb begin
    cpl_push = 1'b0;
    cpl_in = fetch_result_skip;
    if (b_closes) begin
      cpl_push = 1'b1;
      cpl_in = bq_head.cpl;
      cpl_in.status[CPL_WRITE_ERROR] = wr_error_q || b_error;
    end else if (marker_direct) begin
      cpl_push = 1'b1;
      cpl_in = awq_head.cpl;
    end else if (end_take) begin
      cpl_push = 1'b1;
      cpl_in = order_result_cpl;
    end else if (skip_take) begin
      cpl_push = 1'b1;
    end
  end

  bmt_fifo #(
    .WIDTH ($bits(job_cpl_t)),
    .DEPTH (JOB_CPL_DEPTH)
  ) u_cpl_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (cpl_push),
    .in_ready  (cpl_ready),
    .in_data   (cpl_in),
    .out_valid (cpl_valid),
    .out_ready (cpl_pop),
    .out_data  (cpl_head)
  );

  // Collect the write error of a result over its bursts
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_error_q <= 1'b0;
    end else if (b_result) begin
      wr_error_q <= !bq_head.closes && (wr_error_q || b_error);
    end
  end

  // Advance the completion tail as the entries are answered
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cq_tail_q <= '0;
      done_q <= 1'b0;
    end else begin
      if (b_cpl) begin
        cq_tail_q <= cq_tail_q + 1'b1;
      end
      done_q <= b_cpl;
    end
  end

  assign result_regs_cq_tail = cq_tail_q;
  assign result_host_done = done_q;

  // Report errors as sticky bits
  always_comb begin
    sticky_next = '0;
    if (cpl_pop) begin
      sticky_next[JST_DESC_ERROR] = cpl_head.status[CPL_DESC_ERROR];
      sticky_next[JST_MALFORMED] = cpl_head.status[CPL_MALFORMED];
      sticky_next[JST_READ_ERROR] = cpl_head.status[CPL_READ_ERROR];
      sticky_next[JST_WRITE_ERROR] = cpl_head.status[CPL_WRITE_ERROR];
    end
    sticky_next[JST_CQ_FULL] = cpl_drop;
    sticky_next[JST_CQ_WR_ERROR] = b_cpl && b_error;
    sticky_next[JST_STRAY] = in_go && first_q && !slots_result_valid;
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= sticky_next;
    end
  end

  assign result_regs_sticky_set = sticky_q;

  // Keep the order of write data behind the addresses
  assign worder_in.cpl = cpl_issue;
  assign worder_in.len = cpl_issue ? 4'd0 : awq_head.len;

  bmt_fifo #(
    .WIDTH ($bits(job_worder_t)),
    .DEPTH (JOB_WORDER_DEPTH)
  ) u_worder_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (burst_issue || cpl_issue),
    .in_ready  (worder_ready),
    .in_data   (worder_in),
    .out_valid (worder_valid),
    .out_ready (worder_pop),
    .out_data  (worder_head)
  );

  assign cbeat_in.pos = cq_pos[1:0];
  assign cbeat_in.cpl = cpl_head;
  assign cbeat_in.phase = !cq_issue_q[regs_all_cq_size];

  bmt_fifo #(
    .WIDTH ($bits(job_cpl_beat_t)),
    .DEPTH (CPL_BEAT_DEPTH)
  ) u_cbeat_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (cpl_issue),
    .in_ready  (cbeat_ready),
    .in_data   (cbeat_in),
    .out_valid (cbeat_valid),
    .out_ready (cbeat_pop),
    .out_data  (cbeat_head)
  );

  // Send write data
  assign w_from_cpl = worder_head.cpl;
  assign cpl_bits = {cbeat_head.phase, 23'd0, cbeat_head.cpl.status, cbeat_head.cpl.length,
                     cbeat_head.cpl.index, cbeat_head.cpl.meta};

  always_comb begin
    job_mem_wdata = wdata_head.data;
    job_mem_wstrb = wdata_head.strb;
    job_mem_wlast = w_count_q == worder_head.len;
    job_mem_wvalid = worder_valid && wdata_valid;
    if (w_from_cpl) begin
      job_mem_wdata = MEM_DATA_W'(cpl_bits) << {cbeat_head.pos, 7'd0};
      job_mem_wstrb = (MEM_DATA_W / 8)'(16'hFFFF) << {cbeat_head.pos, 4'd0};
      job_mem_wlast = 1'b1;
      job_mem_wvalid = worder_valid && cbeat_valid;
    end
  end

  assign w_take = job_mem_wvalid && mem_job_wready;
  assign wdata_pop = w_take && !w_from_cpl;
  assign cbeat_pop = w_take && w_from_cpl;
  assign worder_pop = w_take && job_mem_wlast;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      w_count_q <= '0;
    end else if (w_take) begin
      w_count_q <= job_mem_wlast ? '0 : w_count_q + 1'b1;
    end
  end

  // Completions are counted in before they arrive, so the queue always has room
  assign result_unused = ^{mem_job_bresp, written_bytes, cpl_ready};

  assign result_all_busy = in_valid_q || !first_q || awq_valid || bq_valid || cpl_valid
                           || worder_valid || aw_valid_q || (reserved_q != '0)
                           || (cq_issue_q != cq_tail_q);

endmodule

// DMA command table, indexed by tag

module bmt_dma_cmd
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Committed command from EX1
  input logic                                        ex1_cmd_push,
  input logic     [  DMA_TAG_W-1:0]                  ex1_cmd_tag,
  input dma_cmd_t                                    ex1_cmd_cmd,
  input logic     [      SEQ_W-1:0]                  ex1_cmd_seq,
  input logic     [  NUM_LANES-1:0][       XLEN-1:0] ex1_cmd_lane_offset,
  input logic     [  NUM_LANES-1:0][DMEM_ADDR_W-1:0] ex1_cmd_lane_dmem,
  input logic     [DMEM_ADDR_W-1:0]                  ex1_cmd_src_lo,
  input logic     [  DMEM_ADDR_W:0]                  ex1_cmd_src_hi,

  // Lane span of a table write, one cycle after its push
  input logic                   ex2_cmd_span_valid,
  input logic [  DMA_TAG_W-1:0] ex2_cmd_span_tag,
  input logic [DMEM_ADDR_W-1:0] ex2_cmd_span_lo,
  input logic [  DMEM_ADDR_W:0] ex2_cmd_span_hi,

  // Queues of the two directions
  output logic                                                     cmd_rdwalk_valid,
  output logic     [DMA_TAG_W-1:0]                                 cmd_rdwalk_tag,
  input  logic                                                     rdwalk_cmd_pop,
  output logic                                                     cmd_wrwalk_valid,
  output logic     [DMA_TAG_W-1:0]                                 cmd_wrwalk_tag,
  input  logic                                                     wrwalk_cmd_pop,
  output dma_cmd_t [ DMA_TAGS-1:0]                                 cmd_all_cmd,
  output logic     [ DMA_TAGS-1:0][NUM_LANES-1:0][       XLEN-1:0] cmd_all_lane_offset,
  output logic     [ DMA_TAGS-1:0][NUM_LANES-1:0][DMEM_ADDR_W-1:0] cmd_all_lane_dmem,

  // Order behind older load-store accesses
  input  logic                lsu_dma_pending_valid,
  input  logic [   SEQ_W-1:0] lsu_dma_pending_seq,
  output logic [DMA_TAGS-1:0] cmd_all_ordered,

  // Read path events
  input logic                    rd_cmd_inc_valid,
  input logic [   DMA_TAG_W-1:0] rd_cmd_inc_tag,
  input logic [   DMA_INC_W-1:0] rd_cmd_inc_beats,
  input logic                    rd_cmd_issued_valid,
  input logic [   DMA_TAG_W-1:0] rd_cmd_issued_tag,
  input logic                    rd_cmd_dec_valid,
  input logic [   DMA_TAG_W-1:0] rd_cmd_dec_tag,
  input logic                    rd_cmd_skip_valid,
  input logic [   DMA_TAG_W-1:0] rd_cmd_skip_tag,
  input logic                    rd_cmd_err_valid,
  input logic [   DMA_TAG_W-1:0] rd_cmd_err_tag,
  input logic [DMA_STATUS_W-1:0] rd_cmd_err_status,

  // Write path events
  input logic                    wr_cmd_inc_valid,
  input logic [   DMA_TAG_W-1:0] wr_cmd_inc_tag,
  input logic                    wr_cmd_issued_valid,
  input logic [   DMA_TAG_W-1:0] wr_cmd_issued_tag,
  input logic                    wr_cmd_dec_valid,
  input logic [   DMA_TAG_W-1:0] wr_cmd_dec_tag,
  input logic                    wr_cmd_err_valid,
  input logic [   DMA_TAG_W-1:0] wr_cmd_err_tag,
  input logic [DMA_STATUS_W-1:0] wr_cmd_err_status,
  input logic                    wr_cmd_read_valid,
  input logic [   DMA_TAG_W-1:0] wr_cmd_read_tag,
  input logic [ DMEM_ADDR_W-1:0] wr_cmd_read_lo,
  input logic [    DMA_TAGS-1:0] wr_cmd_reading,

  // Completion
  output dma_done_t                    cmd_pipe_done,
  output logic                         cmd_host_err,
  output engine_range_t [DMA_TAGS-1:0] cmd_lsu_unread,
  output logic                         cmd_busy,

  // Oldest write command with data memory reads not yet answered
  output logic             cmd_order_valid,
  output logic [SEQ_W-1:0] cmd_order_seq
);

  localparam int unsigned QUEUE_W = DMA_TAG_W;

  // Per-tag state
  logic [ DMA_TAGS-1:0]                   active_q;
  logic [ DMA_TAGS-1:0]                   issued_q;
  logic [ DMA_TAGS-1:0]                   ordered_q;
  logic [ DMA_TAGS-1:0][  DMA_PEND_W-1:0] count_q;
  logic [ DMA_TAGS-1:0][DMA_STATUS_W-1:0] status_q;
  logic [ DMA_TAGS-1:0][       SEQ_W-1:0] seq_q;
  logic [ DMA_TAGS-1:0][ DMEM_ADDR_W-1:0] src_lo_q;
  logic [ DMA_TAGS-1:0][   DMEM_ADDR_W:0] src_hi_q;
  logic [ DMA_TAGS-1:0]                   finished;

  // Issue events, one cycle late
  logic                                   rd_inc_valid_q;
  logic [DMA_TAG_W-1:0]                   rd_inc_tag_q;
  logic [DMA_INC_W-1:0]                   rd_inc_beats_q;
  logic                                   rd_issued_valid_q;
  logic [DMA_TAG_W-1:0]                   rd_issued_tag_q;
  logic                                   wr_inc_valid_q;
  logic [DMA_TAG_W-1:0]                   wr_inc_tag_q;
  logic                                   wr_issued_valid_q;
  logic [DMA_TAG_W-1:0]                   wr_issued_tag_q;

  // Direction queues
  logic [ DMA_TAGS-1:0][   DMA_TAG_W-1:0] rdq_q;
  logic [    QUEUE_W:0]                   rdq_wr_q;
  logic [    QUEUE_W:0]                   rdq_rd_q;
  logic [ DMA_TAGS-1:0][   DMA_TAG_W-1:0] wrq_q;
  logic [    QUEUE_W:0]                   wrq_wr_q;
  logic [    QUEUE_W:0]                   wrq_rd_q;
  logic                                   push_write;

  // Completion pick
  logic                                   done_pick_valid;
  logic [DMA_TAG_W-1:0]                   done_pick_tag;

  // Age of the data memory reads
  logic [ DMA_TAGS-1:0]                   reading;
  age_t [ DMA_TAGS-1:0]                   read_age;
  age_t                                   read_oldest;
  age_t                                   order_q;

  // Queue each command in its direction
  assign push_write = ex1_cmd_cmd.op[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_wr_q <= '0;
      wrq_wr_q <= '0;
    end else if (ex1_cmd_push) begin
      rdq_wr_q <= push_write ? rdq_wr_q : rdq_wr_q + 1'b1;
      wrq_wr_q <= push_write ? wrq_wr_q + 1'b1 : wrq_wr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ex1_cmd_push && !push_write) begin
      rdq_q[rdq_wr_q[QUEUE_W-1:0]] <= ex1_cmd_tag;
    end
    if (ex1_cmd_push && push_write) begin
      wrq_q[wrq_wr_q[QUEUE_W-1:0]] <= ex1_cmd_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_rd_q <= '0;
    end else if (rdwalk_cmd_pop) begin
      rdq_rd_q <= rdq_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrq_rd_q <= '0;
    end else if (wrwalk_cmd_pop) begin
      wrq_rd_q <= wrq_rd_q + 1'b1;
    end
  end

  assign cmd_rdwalk_valid = rdq_wr_q != rdq_rd_q;
  assign cmd_rdwalk_tag   = rdq_q[rdq_rd_q[QUEUE_W-1:0]];
  assign cmd_wrwalk_valid = wrq_wr_q != wrq_rd_q;
  assign cmd_wrwalk_tag   = wrq_q[wrq_rd_q[QUEUE_W-1:0]];

  // Register the burst issue events of the two paths. They come from the
  // memory port's address ready, which arrives late in the cycle, so the
  // count adders and the issued flags take them one cycle later. A command
  // is counted issued no earlier than its last count, and an answer comes at
  // least one cycle after its burst, so no count runs below zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_inc_valid_q    <= 1'b0;
      rd_issued_valid_q <= 1'b0;
      wr_inc_valid_q    <= 1'b0;
      wr_issued_valid_q <= 1'b0;
    end else begin
      rd_inc_valid_q    <= rd_cmd_inc_valid;
      rd_issued_valid_q <= rd_cmd_issued_valid;
      wr_inc_valid_q    <= wr_cmd_inc_valid;
      wr_issued_valid_q <= wr_cmd_issued_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_cmd_inc_valid) begin
      rd_inc_tag_q   <= rd_cmd_inc_tag;
      rd_inc_beats_q <= rd_cmd_inc_beats;
    end
    if (rd_cmd_issued_valid) begin
      rd_issued_tag_q <= rd_cmd_issued_tag;
    end
    if (wr_cmd_inc_valid) begin
      wr_inc_tag_q <= wr_cmd_inc_tag;
    end
    if (wr_cmd_issued_valid) begin
      wr_issued_tag_q <= wr_cmd_issued_tag;
    end
  end

  for (genvar t = 0; t < DMA_TAGS; t++) begin : g_tag
    logic                 push_here;
    logic                 done_here;
    logic [DMA_INC_W-1:0] add;
    logic [          1:0] sub;

    assign push_here = ex1_cmd_push && (ex1_cmd_tag == DMA_TAG_W'(t));
    assign done_here = done_pick_valid && (done_pick_tag == DMA_TAG_W'(t));

    // Hold the command and its lanes
    always_ff @(posedge clk) begin
      if (push_here) begin
        cmd_all_cmd[t] <= ex1_cmd_cmd;
        seq_q[t] <= ex1_cmd_seq;
        cmd_all_lane_offset[t] <= ex1_cmd_lane_offset;
        cmd_all_lane_dmem[t] <= ex1_cmd_lane_dmem;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[t] <= 1'b0;
      end else if (push_here || done_here) begin
        active_q[t] <= push_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q[t] <= 1'b0;
      end else if (push_here) begin
        issued_q[t] <= 1'b0;
      end else if ((rd_issued_valid_q && (rd_issued_tag_q == DMA_TAG_W'(t)))
                   || (wr_issued_valid_q && (wr_issued_tag_q == DMA_TAG_W'(t)))) begin
        issued_q[t] <= 1'b1;
      end
    end

    // Mark the command ordered once no older load-store access waits outside the window
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ordered_q[t] <= 1'b0;
      end else if (push_here) begin
        ordered_q[t] <= 1'b0;
      end else if (active_q[t] && (!lsu_dma_pending_valid || seq_older(
              seq_q[t], lsu_dma_pending_seq
          ))) begin
        ordered_q[t] <= 1'b1;
      end
    end

    // Count beats or bursts still owed
    assign add = ((rd_inc_valid_q && (rd_inc_tag_q == DMA_TAG_W'(t))) ? rd_inc_beats_q : '0)
               + DMA_INC_W'(wr_inc_valid_q && (wr_inc_tag_q == DMA_TAG_W'(t)));
    assign sub = 2'(rd_cmd_dec_valid && (rd_cmd_dec_tag == DMA_TAG_W'(t)))
               + 2'(rd_cmd_skip_valid && (rd_cmd_skip_tag == DMA_TAG_W'(t)))
               + 2'(wr_cmd_dec_valid && (wr_cmd_dec_tag == DMA_TAG_W'(t)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[t] <= '0;
      end else if ((add != '0) || (sub != '0)) begin
        count_q[t] <= count_q[t] + DMA_PEND_W'(add) - DMA_PEND_W'(sub);
      end
    end

    // Collect error responses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        status_q[t] <= '0;
      end else if (push_here) begin
        status_q[t] <= '0;
      end else begin
        if (rd_cmd_err_valid && (rd_cmd_err_tag == DMA_TAG_W'(t))) begin
          status_q[t] <= status_q[t] | rd_cmd_err_status;
        end
        if (wr_cmd_err_valid && (wr_cmd_err_tag == DMA_TAG_W'(t))) begin
          status_q[t] <= status_q[t] | wr_cmd_err_status;
        end
      end
    end

    // Unread source of a write command
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        src_lo_q[t] <= '0;
        src_hi_q[t] <= '0;
      end else if (push_here) begin
        src_lo_q[t] <= ex1_cmd_src_lo;
        src_hi_q[t] <= ex1_cmd_src_hi;
      end else if (ex2_cmd_span_valid && (ex2_cmd_span_tag == DMA_TAG_W'(t))) begin
        src_lo_q[t] <= ex2_cmd_span_lo;
        src_hi_q[t] <= ex2_cmd_span_hi;
      end else if (wr_cmd_read_valid && (wr_cmd_read_tag == DMA_TAG_W'(t))
                   && !cmd_all_cmd[t].op[1]) begin
        src_lo_q[t] <= wr_cmd_read_lo;
      end
    end

    assign cmd_lsu_unread[t].valid = active_q[t] && cmd_all_cmd[t].op[0];
    assign cmd_lsu_unread[t].seq = seq_q[t];
    assign cmd_lsu_unread[t].lo = src_lo_q[t];
    assign cmd_lsu_unread[t].hi = src_hi_q[t];

    assign finished[t] = active_q[t] && issued_q[t] && (count_q[t] == '0);

    // A write command reads until its last burst has left the walker and the
    // write path has every read answered
    assign reading[t] = active_q[t] && cmd_all_cmd[t].op[0] && (!issued_q[t] || wr_cmd_reading[t]);
    assign read_age[t] = '{valid: reading[t], seq: seq_q[t]};
  end

  // Oldest reading command, as a tree, registered
  always_comb begin
    age_t [DMA_TAGS-1:0] stage;
    stage = read_age;
    for (int width = DMA_TAGS >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        stage[i] = age_older(stage[2*i], stage[2*i+1]);
      end
    end
    read_oldest = stage[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q <= '0;
    end else begin
      order_q <= read_oldest;
    end
  end

  assign cmd_order_valid = order_q.valid;
  assign cmd_order_seq   = order_q.seq;

  // Complete one tag per cycle
  always_comb begin
    done_pick_valid = finished != '0;
    done_pick_tag   = '0;
    for (int t = DMA_TAGS - 1; t >= 0; t--) begin
      if (finished[t]) begin
        done_pick_tag = DMA_TAG_W'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pipe_done <= '0;
    end else begin
      cmd_pipe_done.valid <= done_pick_valid;
      cmd_pipe_done.tag <= done_pick_tag;
      cmd_pipe_done.status <= status_q[done_pick_tag];
    end
  end

  assign cmd_host_err = cmd_pipe_done.valid && (cmd_pipe_done.status != '0);
  assign cmd_all_ordered = ordered_q;
  assign cmd_busy = (active_q != '0) || cmd_pipe_done.valid;

endmodule

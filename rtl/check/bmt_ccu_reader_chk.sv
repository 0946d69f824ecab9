// CRC reader requests against the queued commands

module bmt_ccu_reader_chk
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter int unsigned LIVE_BOUND = 4
) (
  input logic clk,
  input logic rst_n,

  input ccu_cmd_t [CCU_CMDQ_DEPTH-1:0] cmdq_rd_entry,
  input logic     [  CCU_CMDQ_IDX_W:0] cmdq_rd_wr_ptr,
  input logic                          rd_cmdq_advance,
  input logic     [CCU_CMDQ_IDX_W-1:0] rd_cmdq_advance_idx,
  input logic                          rd_cmdq_advance_block,
  input logic     [   DMEM_ADDR_W-1:0] rd_cmdq_next_start,
  input logic                          rd_cmdq_release,
  input logic     [CCU_CMDQ_IDX_W-1:0] rd_cmdq_release_idx,
  input logic                          rd_cmdq_null_release,
  input logic     [CCU_CMDQ_IDX_W-1:0] rd_cmdq_null_idx,

  input logic     ccu_ldm_req_valid,
  input logic     ldm_ccu_req_ready,
  input ldm_req_t ccu_ldm_req,

  input logic        lsu_ccu_pending_valid,
  input ring_state_t periph_ccu_ring,
  input logic        rob_room
);

  localparam int unsigned IDX_W = CCU_CMDQ_IDX_W;
  localparam int unsigned BEAT_W = CCU_LEN_W - 5;
  localparam int unsigned COUNT_W = CCU_COUNT_W;
  localparam int unsigned SUM_W = XLEN + 4;
  localparam int unsigned RING_W = $clog2(DMEM_BYTES / 2);
  localparam int unsigned IDLE_W = $clog2(LIVE_BOUND + 1) + 1;

  // Commands as queued, each with the block and beat it requests next
  logic [CCU_CMDQ_DEPTH-1:0]                  valid_q;
  logic [CCU_CMDQ_DEPTH-1:0][DMEM_ADDR_W-1:0] start_q;
  logic [CCU_CMDQ_DEPTH-1:0][      SUM_W-1:0] distance_q;
  logic [CCU_CMDQ_DEPTH-1:0][    COUNT_W-1:0] count_q;
  logic [CCU_CMDQ_DEPTH-1:0][     BEAT_W-1:0] beats_q;
  logic [CCU_CMDQ_DEPTH-1:0][    COUNT_W-1:0] block_q;
  logic [CCU_CMDQ_DEPTH-1:0][     BEAT_W-1:0] beat_q;
  logic [         IDX_W:0]                    wr_ptr_q;
  logic [       IDX_W-1:0]                    head_q;

  logic                 push;
  logic [    IDX_W-1:0] push_idx;
  ccu_cmd_t             push_cmd;
  logic [   BEAT_W-1:0] push_beats;
  logic                 accept;
  logic                 head_last_beat;
  logic                 head_last_block;
  logic [    SUM_W-1:0] head_addr;
  logic [    SUM_W-1:0] head_next_start;
  logic [    IDX_W-1:0] null_idx;
  logic                 free;
  logic                 free_q;
  logic                 accept_q;
  logic [   IDLE_W-1:0] idle_q;

  // Note a push by the move of the queue's write pointer
  assign push       = cmdq_rd_wr_ptr != wr_ptr_q;
  assign push_idx   = wr_ptr_q[IDX_W-1:0];
  assign push_cmd   = cmdq_rd_entry[push_idx];
  assign push_beats = BEAT_W'((push_cmd.len + (CCU_LEN_W + 1)'(CCU_BLOCK_BYTES - 1)) >> 6);
  assign accept     = ccu_ldm_req_valid && ldm_ccu_req_ready;

  // Expect the next beat of the oldest command
  assign head_last_beat  = beat_q[head_q] == beats_q[head_q] - 1'b1;
  assign head_last_block = block_q[head_q] == count_q[head_q] - 1'b1;
  assign head_addr       = SUM_W'(start_q[head_q]) + SUM_W'(block_q[head_q]) * distance_q[head_q]
      + (SUM_W'(beat_q[head_q]) << 6);
  assign head_next_start = SUM_W'(start_q[head_q])
      + (SUM_W'(block_q[head_q]) + 1'b1) * distance_q[head_q];
  assign null_idx        = head_q + IDX_W'(rd_cmdq_release);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      head_q   <= '0;
      valid_q  <= '0;
    end else begin
      wr_ptr_q <= cmdq_rd_wr_ptr;
      head_q   <= head_q + IDX_W'(rd_cmdq_release) + IDX_W'(rd_cmdq_null_release);
      if (rd_cmdq_release) begin
        valid_q[head_q] <= 1'b0;
      end
      if (rd_cmdq_null_release) begin
        valid_q[null_idx] <= 1'b0;
      end
      if (push) begin
        valid_q[push_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      start_q[push_idx]    <= push_cmd.lo;
      distance_q[push_idx] <= SUM_W'(push_cmd.distance);
      count_q[push_idx]    <= push_cmd.info.guard ? COUNT_W'(push_cmd.element_last) + 1'b1
          : COUNT_W'(1);
      beats_q[push_idx]    <= push_beats;
      block_q[push_idx]    <= '0;
      beat_q[push_idx]     <= '0;
    end
    if (accept) begin
      beat_q[head_q] <= head_last_beat ? '0 : beat_q[head_q] + 1'b1;
      if (head_last_beat) begin
        block_q[head_q] <= block_q[head_q] + 1'b1;
      end
    end
  end

  // Count cycles in which memory, load-store order, ring and reorder buffer
  // hold nothing while a beat is owed and none is requested
  assign free = ldm_ccu_req_ready && !lsu_ccu_pending_valid && rob_room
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
    end else if (accept || !valid_q[head_q] || (beats_q[head_q] == '0)) begin
      idle_q <= '0;
    end else if (free && (idle_q != '1)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  a_reader_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> valid_q[head_q] && (beats_q[head_q] != '0))
  else $error("block request with no beat owed");

  a_reader_beat_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> ccu_ldm_req.addr == DMEM_ADDR_W'(head_addr))
  else
    $error(
        "block request at 0x%0h, expected block %0d beat %0d at 0x%0h",
        ccu_ldm_req.addr,
        block_q[head_q],
        beat_q[head_q],
        head_addr
    );

  a_reader_beat_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_ldm_req_valid |-> (ccu_ldm_req.kind == LDM_BLOCK) && !ccu_ldm_req.write)
  else $error("CRC reader request is not a block read");

  a_reader_beat_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> rd_cmdq_advance && (rd_cmdq_advance_idx == head_q))
  else $error("block request does not advance its command's queue entry");

  a_reader_next_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> rd_cmdq_advance_block == (head_last_beat && !head_last_block))
  else $error("unread bound not moved to the next block's start exactly at a block's last beat");

  a_reader_next_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && rd_cmdq_advance_block |-> rd_cmdq_next_start == DMEM_ADDR_W'(head_next_start))
  else
    $error(
        "unread bound moved to 0x%0h after block %0d, expected 0x%0h",
        rd_cmdq_next_start,
        block_q[head_q],
        head_next_start
    );

  a_reader_release_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> rd_cmdq_release == (head_last_beat && head_last_block))
  else $error("command released %0s its last beat", rd_cmdq_release ? "before" : "after");

  a_reader_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_cmdq_release |-> accept && (rd_cmdq_release_idx == head_q))
    and (rd_cmdq_null_release |-> (rd_cmdq_null_idx == null_idx) && valid_q[null_idx]
                                  && (beats_q[null_idx] == '0)))
  else $error("command released out of queue order");

  a_reader_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_q && free_q && free && valid_q[head_q] && (beats_q[head_q] != '0)
    && ((block_q[head_q] != '0) || (beat_q[head_q] != '0)) |-> accept)
  else $error("gap before block %0d beat %0d", block_q[head_q], beat_q[head_q]);

  a_reader_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q < IDLE_W'(LIVE_BOUND))
  else $error("no block requested in %0d free cycles with a beat owed", LIVE_BOUND);

endmodule

// DMA command walker: segments and bursts of one direction

module bmt_dma_walk
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Head of the direction's command queue and its operands
  input  logic                                      queue_walk_valid,
  input  logic     [DMA_TAG_W-1:0]                  queue_walk_tag,
  output logic                                      walk_queue_pop,
  input  dma_cmd_t                                  cmd_walk_cmd,
  input  logic     [NUM_LANES-1:0][       XLEN-1:0] cmd_walk_lane_offset,
  input  logic     [NUM_LANES-1:0][DMEM_ADDR_W-1:0] cmd_walk_lane_dmem,

  // Bursts to the engine
  output logic       walk_eng_valid,
  output dma_burst_t walk_eng_burst,
  input  logic       eng_walk_ready,

  output logic walk_busy
);

  // Lane selection
  logic                               fresh_q;
  logic       [        NUM_LANES-1:0] lanes_left_q;
  logic       [        NUM_LANES-1:0] lanes_left;
  logic       [        NUM_LANES-1:0] lanes_rest;
  logic       [$clog2(NUM_LANES)-1:0] lane_idx;
  logic                               table_cmd;
  logic                               select_last;
  logic                               select_move;
  dma_seg_t                           select_seg;

  // Selected segment
  logic                               sel_valid_q;
  dma_seg_t                           sel_q;
  logic                               sel_take;

  // Segment being cut
  logic                               seg_valid_q;
  logic                               seg_empty_q;
  logic                               seg_last_q;
  logic       [        DMA_TAG_W-1:0] seg_tag_q;
  logic       [       MEM_ADDR_W-1:0] seg_host_q;
  logic       [      DMEM_ADDR_W-1:0] seg_dmem_q;
  logic       [        DMA_LEN_W-1:0] seg_left_q;
  logic       [     DMA_BBYTES_W-1:0] cut_room;
  logic       [     DMA_BBYTES_W-1:0] cut_bytes;
  logic       [       DMA_ALEN_W-1:0] cut_beats_m1;
  logic                               cut_done;
  logic                               cut_move;

  // Burst register
  logic                               out_valid_q;
  dma_burst_t                         out_q;

  // Pick the lowest lane not yet walked
  assign table_cmd  = cmd_walk_cmd.op[1];
  assign lanes_left = fresh_q ? cmd_walk_cmd.lane_en : lanes_left_q;

  always_comb begin
    lane_idx = '0;
    for (int i = NUM_LANES - 1; i >= 0; i--) begin
      if (lanes_left[i]) begin
        lane_idx = ($clog2(NUM_LANES))'(i);
      end
    end
  end

  assign lanes_rest = lanes_left & ~(NUM_LANES'(1) << lane_idx);
  assign select_last = !table_cmd || (lanes_rest == '0);
  assign select_move = queue_walk_valid && (!sel_valid_q || sel_take);
  assign walk_queue_pop = select_move && select_last;

  always_comb begin
    select_seg = '0;
    select_seg.cmd_last = select_last;
    select_seg.tag = queue_walk_tag;
    select_seg.host_base = cmd_walk_cmd.host_addr;
    if (table_cmd) begin
      select_seg.empty = lanes_left == '0;
      select_seg.host_offset = cmd_walk_lane_offset[lane_idx];
      select_seg.dmem_addr = cmd_walk_lane_dmem[lane_idx];
      select_seg.len = (lanes_left == '0) ? '0 : DMA_LEN_W'(DMA_ENTRY_BYTES);
    end else begin
      select_seg.empty = cmd_walk_cmd.len == '0;
      select_seg.dmem_addr = cmd_walk_cmd.dmem_addr;
      select_seg.len = cmd_walk_cmd.len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      lanes_left_q <= '0;
    end else if (select_move) begin
      fresh_q <= select_last;
      lanes_left_q <= lanes_rest;
    end
  end

  // Hold the selected segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else if (select_move || sel_take) begin
      sel_valid_q <= select_move;
    end
  end

  always_ff @(posedge clk) begin
    if (select_move) begin
      sel_q <= select_seg;
    end
  end

  // Cut bursts at the 1 KB boundaries, which also keeps them inside 4 KB pages
  assign cut_room = DMA_BBYTES_W'(DMA_BURST_BYTES) - DMA_BBYTES_W'(seg_host_q[DMA_BOUND_W-1:0]);
  assign cut_bytes = seg_empty_q ? '0
                   : (seg_left_q < DMA_LEN_W'(cut_room)) ? DMA_BBYTES_W'(seg_left_q) : cut_room;
  assign cut_beats_m1 = DMA_ALEN_W'((DMA_BOUND_W'(seg_host_q[DMA_OFF_W-1:0]) + DMA_BOUND_W'(cut_bytes)
                                     - DMA_BOUND_W'(1)) >> DMA_OFF_W);
  assign cut_done = seg_left_q == DMA_LEN_W'(cut_bytes);
  assign cut_move = seg_valid_q && (!out_valid_q || eng_walk_ready);
  assign sel_take = sel_valid_q && (!seg_valid_q || (cut_move && cut_done));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= 1'b0;
    end else if (sel_take || (cut_move && cut_done)) begin
      seg_valid_q <= sel_take;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_take) begin
      seg_empty_q <= sel_q.empty;
      seg_last_q  <= sel_q.cmd_last;
      seg_tag_q   <= sel_q.tag;
      seg_host_q  <= sel_q.host_base + MEM_ADDR_W'(sel_q.host_offset);
      seg_dmem_q  <= sel_q.dmem_addr;
      seg_left_q  <= sel_q.len;
    end else if (cut_move) begin
      seg_host_q <= seg_host_q + MEM_ADDR_W'(cut_bytes);
      seg_dmem_q <= seg_dmem_q + DMEM_ADDR_W'(cut_bytes);
      seg_left_q <= seg_left_q - DMA_LEN_W'(cut_bytes);
    end
  end

  // Present one burst per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (cut_move || eng_walk_ready) begin
      out_valid_q <= cut_move;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_move) begin
      out_q.empty <= seg_empty_q;
      out_q.cmd_last <= seg_last_q && cut_done;
      out_q.tag <= seg_tag_q;
      out_q.host_addr <= seg_host_q;
      out_q.dmem_addr <= seg_dmem_q;
      out_q.bytes <= cut_bytes;
      out_q.beats_m1 <= cut_beats_m1;
    end
  end

  assign walk_eng_valid = out_valid_q;
  assign walk_eng_burst = out_q;
  assign walk_busy = queue_walk_valid || sel_valid_q || seg_valid_q || out_valid_q;

endmodule

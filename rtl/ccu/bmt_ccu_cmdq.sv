// CRC command queue

module bmt_ccu_cmdq
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                     ex1_cmdq_push,
  input ccu_cmd_t                 ex1_cmdq_cmd,
  input logic     [DMEM_ADDR_W:0] ex1_cmdq_end,

  input logic                      rd_cmdq_advance,
  input logic [CCU_CMDQ_IDX_W-1:0] rd_cmdq_advance_idx,
  input logic                      rd_cmdq_advance_block,
  input logic [   DMEM_ADDR_W-1:0] rd_cmdq_next_start,
  input logic                      rd_cmdq_release,
  input logic [CCU_CMDQ_IDX_W-1:0] rd_cmdq_release_idx,
  input logic                      rd_cmdq_null_release,
  input logic [CCU_CMDQ_IDX_W-1:0] rd_cmdq_null_idx,

  output ccu_cmd_t      [CCU_CMDQ_DEPTH-1:0] cmdq_rd_entry,
  output logic          [  CCU_CMDQ_IDX_W:0] cmdq_rd_wr_ptr,
  output logic          [  CCU_CMDQ_IDX_W:0] cmdq_all_count,
  output logic          [CCU_CMDQ_DEPTH-1:0] cmdq_all_valid,
  output engine_range_t [CCU_CMDQ_DEPTH-1:0] cmdq_lsu_unread
);

  logic [  CCU_CMDQ_IDX_W:0]                wr_ptr_q;
  logic [  CCU_CMDQ_IDX_W:0]                count_q;
  logic [               1:0]                release_count;
  logic [CCU_CMDQ_DEPTH-1:0][DMEM_ADDR_W:0] end_q;

  assign release_count = {1'b0, rd_cmdq_release} + {1'b0, rd_cmdq_null_release};

  // Allocate in order at the tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (ex1_cmdq_push) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (ex1_cmdq_push || (release_count != '0)) begin
      count_q <= count_q + (CCU_CMDQ_IDX_W + 1)'(ex1_cmdq_push)
                 - (CCU_CMDQ_IDX_W + 1)'(release_count);
    end
  end

  for (genvar e = 0; e < CCU_CMDQ_DEPTH; e++) begin : g_entry
    logic push_here;
    logic advance_here;
    logic release_here;

    assign push_here = ex1_cmdq_push && (wr_ptr_q[CCU_CMDQ_IDX_W-1:0] == CCU_CMDQ_IDX_W'(e));
    assign advance_here = rd_cmdq_advance && (rd_cmdq_advance_idx == CCU_CMDQ_IDX_W'(e));
    assign release_here = (rd_cmdq_release && (rd_cmdq_release_idx == CCU_CMDQ_IDX_W'(e)))
                          || (rd_cmdq_null_release && (rd_cmdq_null_idx == CCU_CMDQ_IDX_W'(e)));

    // Track occupancy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmdq_all_valid[e] <= 1'b0;
      end else if (push_here || release_here) begin
        cmdq_all_valid[e] <= push_here;
      end
    end

    // Hold the command and move its low bound as reads are accepted, to the
    // reader's start of the next block after a block's last read
    always_ff @(posedge clk) begin
      if (push_here) begin
        cmdq_rd_entry[e] <= ex1_cmdq_cmd;
        end_q[e]         <= ex1_cmdq_end;
      end else if (advance_here && rd_cmdq_advance_block) begin
        cmdq_rd_entry[e].lo <= rd_cmdq_next_start;
      end else if (advance_here) begin
        cmdq_rd_entry[e].lo <= cmdq_rd_entry[e].lo + DMEM_ADDR_W'(CCU_BLOCK_BYTES);
      end
    end

    // Report bytes not yet read to the load-store unit
    assign cmdq_lsu_unread[e].valid = cmdq_all_valid[e] && (cmdq_rd_entry[e].len != '0);
    assign cmdq_lsu_unread[e].seq   = cmdq_rd_entry[e].seq;
    assign cmdq_lsu_unread[e].lo    = cmdq_rd_entry[e].lo;
    assign cmdq_lsu_unread[e].hi    = end_q[e];
  end

  assign cmdq_rd_wr_ptr = wr_ptr_q;
  assign cmdq_all_count = count_q;

endmodule

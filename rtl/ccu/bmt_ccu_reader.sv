// CRC stream reader with its reorder buffer

module bmt_ccu_reader
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input logic clk,
  input logic rst_n,

  input  ccu_cmd_t [CCU_CMDQ_DEPTH-1:0] cmdq_rd_entry,
  input  logic     [  CCU_CMDQ_IDX_W:0] cmdq_rd_wr_ptr,
  output logic                          rd_cmdq_advance,
  output logic     [CCU_CMDQ_IDX_W-1:0] rd_cmdq_advance_idx,
  output logic                          rd_cmdq_advance_block,
  output logic     [   DMEM_ADDR_W-1:0] rd_cmdq_next_start,
  output logic                          rd_cmdq_release,
  output logic     [CCU_CMDQ_IDX_W-1:0] rd_cmdq_release_idx,
  output logic                          rd_cmdq_null_release,
  output logic     [CCU_CMDQ_IDX_W-1:0] rd_cmdq_null_idx,

  output logic     ccu_ldm_req_valid,
  input  logic     ldm_ccu_req_ready,
  output ldm_req_t ccu_ldm_req,
  input  ldm_rsp_t ldm_ccu_rsp,

  input logic                    lsu_ccu_pending_valid,
  input logic        [SEQ_W-1:0] lsu_ccu_pending_seq,
  input ring_state_t             periph_ccu_ring,

  output logic                            rd_prep_valid_d1,
  output logic          [CCU_BLOCK_W-1:0] rd_prep_data_d1,
  output ccu_blk_meta_t                   rd_prep_meta_d1,

  output logic rd_all_busy
);

  localparam int unsigned RING_BASE = DMEM_BYTES / 2;
  localparam int unsigned RING_W = $clog2(RING_BASE);
  localparam int unsigned ROB_IDX_W = LDM_TAG_W;
  localparam int unsigned ADDR_W = DMEM_ADDR_W;

  if ((2 ** $clog2(DMEM_BYTES)) != DMEM_BYTES) begin : g_size_check
    $error("bmt_ccu_reader: DMEM_BYTES must be a power of two for the ring check");
  end

  // Block generation state
  logic          [  CCU_CMDQ_IDX_W:0]                  cand_ptr_q;
  logic                                                cand_fresh_q;
  logic                                                cand_begin_q;
  logic          [        ADDR_W-1:0]                  cand_addr_q;
  logic          [       CCU_LEN_W:0]                  cand_rem_q;
  logic          [        ADDR_W-1:0]                  cand_block_q;
  logic          [ CCU_ELEMENT_W-1:0]                  cand_element_q;
  logic          [        ADDR_W-1:0]                  cand_addr_next;
  logic          [       CCU_LEN_W:0]                  cand_rem_next;
  logic          [        ADDR_W-1:0]                  cand_block_next;
  logic          [ CCU_ELEMENT_W-1:0]                  cand_element_next;

  ccu_cmd_t                                            gen_cmd;
  logic                                                gen_valid;
  logic          [        ADDR_W-1:0]                  gen_addr;
  logic          [       CCU_LEN_W:0]                  gen_rem;
  logic          [        ADDR_W-1:0]                  gen_block;
  logic          [        ADDR_W-1:0]                  gen_block_next;
  logic          [ CCU_ELEMENT_W-1:0]                  gen_element;
  logic                                                gen_block_last;
  logic                                                gen_cmd_last;
  logic                                                gen_last;
  logic                                                gen_null;
  logic          [    CCU_FILL_W-1:0]                  gen_fill;
  logic          [        ADDR_W-1:0]                  gen_end_last;
  logic                                                gen_move;
  ccu_info_t                                           gen_info;

  // Check stage
  logic                                                chk_valid_q;
  logic          [CCU_CMDQ_IDX_W-1:0]                  chk_idx_q;
  logic          [        ADDR_W-1:0]                  chk_addr_q;
  logic          [        ADDR_W-1:0]                  chk_end_last_q;
  logic          [    CCU_FILL_W-1:0]                  chk_fill_q;
  logic                                                chk_first_q;
  logic                                                chk_block_last_q;
  logic                                                chk_last_q;
  logic                                                chk_null_q;
  logic          [         SEQ_W-1:0]                  chk_seq_q;
  ccu_info_t                                           chk_info_q;

  logic                                                chk_order_ok;
  logic                                                chk_ring_wait;
  logic                                                chk_move;
  logic                                                chk_req_load;
  logic                                                chk_null_move;

  // Ring offsets
  logic          [        RING_W-1:0]                  ring_start_low;
  logic          [        RING_W-1:0]                  ring_start_off;
  logic          [        RING_W-1:0]                  ring_end_off;
  logic          [        RING_W-1:0]                  ring_unwritten;

  // Request stage
  logic                                                req_valid_q;
  logic          [        ADDR_W-1:0]                  req_addr_q;
  logic          [     LDM_TAG_W-1:0]                  req_tag_q;
  logic          [CCU_CMDQ_IDX_W-1:0]                  req_idx_q;
  logic                                                req_next_block_q;
  logic          [        ADDR_W-1:0]                  req_next_start_q;
  logic                                                req_last_q;
  logic                                                req_accept;
  logic                                                req_free;

  // Reorder buffer
  logic          [       ROB_IDX_W:0]                  rob_wr_q;
  logic          [       ROB_IDX_W:0]                  rob_rd_q;
  logic          [       ROB_IDX_W:0]                  rob_count;
  logic          [ CCU_ROB_DEPTH-1:0]                  rob_valid_q;
  logic          [   CCU_BLOCK_W-1:0]                  rob_head_data;
  ccu_blk_meta_t [ CCU_ROB_DEPTH-1:0]                  rob_meta_q;
  logic                                                rob_room;
  logic                                                rob_pop;

  // Generate the next block of the oldest command not fully generated
  assign gen_cmd        = cmdq_rd_entry[cand_ptr_q[CCU_CMDQ_IDX_W-1:0]];
  assign gen_valid      = cand_ptr_q != cmdq_rd_wr_ptr;
  assign gen_addr       = cand_fresh_q ? gen_cmd.lo : cand_addr_q;
  assign gen_rem        = cand_fresh_q ? gen_cmd.len : cand_rem_q;
  assign gen_block      = cand_fresh_q ? gen_cmd.lo : cand_block_q;
  assign gen_element    = cand_fresh_q ? '0 : cand_element_q;
  assign gen_block_next = gen_block + gen_cmd.distance;
  assign gen_block_last = gen_rem <= (CCU_LEN_W + 1)'(CCU_BLOCK_BYTES);
  assign gen_cmd_last   = !gen_cmd.info.guard || (gen_element == gen_cmd.element_last);
  assign gen_last       = gen_block_last && gen_cmd_last;
  assign gen_null       = gen_rem == '0;
  assign gen_fill       = gen_block_last ? gen_rem[CCU_FILL_W-1:0] : CCU_FILL_W'(CCU_BLOCK_BYTES);
  assign gen_end_last   = gen_addr + ADDR_W'(gen_fill) - 1'b1;
  assign gen_move       = gen_valid && (!chk_valid_q || chk_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_ptr_q   <= '0;
      cand_fresh_q <= 1'b1;
      cand_begin_q <= 1'b0;
    end else if (gen_move) begin
      cand_ptr_q   <= gen_last ? cand_ptr_q + 1'b1 : cand_ptr_q;
      cand_fresh_q <= gen_last;
      cand_begin_q <= gen_block_last && !gen_last;
    end
  end

  // Step through a block, then restart at the next block of a guard command.
  // The state also loads after a command's last block, which the fresh flag
  // then ignores, so the late move from the ring check only enables the flops.
  always_comb begin
    if (gen_block_last) begin
      cand_addr_next    = gen_block_next;
      cand_rem_next     = gen_cmd.len;
      cand_block_next   = gen_block_next;
      cand_element_next = gen_element + 1'b1;
    end else begin
      cand_addr_next    = gen_addr + ADDR_W'(CCU_BLOCK_BYTES);
      cand_rem_next     = gen_rem - (CCU_LEN_W + 1)'(CCU_BLOCK_BYTES);
      cand_block_next   = gen_block;
      cand_element_next = gen_element;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_addr_q    <= '0;
      cand_rem_q     <= '0;
      cand_block_q   <= '0;
      cand_element_q <= '0;
    end else if (gen_move) begin
      cand_addr_q    <= cand_addr_next;
      cand_rem_q     <= cand_rem_next;
      cand_block_q   <= cand_block_next;
      cand_element_q <= cand_element_next;
    end
  end

  // Number the block's result within its command
  always_comb begin
    gen_info          = gen_cmd.info;
    gen_info.element  = gen_element;
    gen_info.cmd_last = gen_cmd_last;
  end

  // Load the check stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q <= 1'b0;
    end else if (gen_move || chk_move) begin
      chk_valid_q <= gen_move;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_move) begin
      chk_idx_q        <= cand_ptr_q[CCU_CMDQ_IDX_W-1:0];
      chk_addr_q       <= gen_addr;
      chk_end_last_q   <= gen_end_last;
      chk_fill_q       <= gen_fill;
      chk_first_q      <= cand_fresh_q || cand_begin_q;
      chk_block_last_q <= gen_block_last;
      chk_last_q       <= gen_last;
      chk_null_q       <= gen_null;
      chk_seq_q        <= gen_cmd.seq;
      chk_info_q       <= gen_info;
    end
  end

  // Wait for every older load-store access to enter the memory window
  assign chk_order_ok = chk_null_q || !lsu_ccu_pending_valid || seq_older(
      chk_seq_q, lsu_ccu_pending_seq
  );

  // Hold a block that reaches ring bytes ingress has not written yet. A block
  // that starts below the ring is checked from the ring base, offset zero.
  assign ring_start_low = chk_addr_q[RING_W] ? chk_addr_q[RING_W-1:0] : '0;
  assign ring_start_off = ring_start_low - RING_W'(periph_ccu_ring.wr_ptr);
  assign ring_end_off = RING_W'(chk_end_last_q) - RING_W'(periph_ccu_ring.wr_ptr);
  assign ring_unwritten = RING_W'(periph_ccu_ring.free_end) - RING_W'(periph_ccu_ring.wr_ptr);
  assign chk_ring_wait   = periph_ccu_ring.active && !chk_null_q && chk_end_last_q[RING_W]
                           && (ring_unwritten != '0)
                           && ((ring_start_off < ring_unwritten)
                               || (ring_end_off < ring_start_off));

  assign rob_count = rob_wr_q - rob_rd_q;
  assign rob_room = rob_count < (ROB_IDX_W + 1)'(CCU_ROB_DEPTH);
  assign req_accept = req_valid_q && ldm_ccu_req_ready;
  assign req_free = !req_valid_q || ldm_ccu_req_ready;
  assign chk_move = chk_valid_q && chk_order_ok && !chk_ring_wait && rob_room && req_free;
  assign chk_req_load = chk_move && !chk_null_q;
  assign chk_null_move = chk_move && chk_null_q;

  // Present the block read, stable until accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (chk_req_load || req_accept) begin
      req_valid_q <= chk_req_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_addr_q       <= '0;
      req_tag_q        <= '0;
      req_idx_q        <= '0;
      req_next_block_q <= 1'b0;
      req_last_q       <= 1'b0;
    end else if (chk_req_load) begin
      req_addr_q       <= chk_addr_q;
      req_tag_q        <= rob_wr_q[ROB_IDX_W-1:0];
      req_idx_q        <= chk_idx_q;
      req_next_block_q <= chk_block_last_q && !chk_last_q;
      req_last_q       <= chk_last_q;
    end
  end

  // Take the next block's start from the walk, which holds it while the check
  // stage holds a block's last read. The load follows the request register's
  // room and not the check stage's move, which is late behind the ring check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_next_start_q <= '0;
    end else if (req_free) begin
      req_next_start_q <= cand_block_q;
    end
  end

  always_comb begin
    ccu_ldm_req       = '0;
    ccu_ldm_req.kind  = LDM_BLOCK;
    ccu_ldm_req.write = 1'b0;
    ccu_ldm_req.addr  = req_addr_q;
    ccu_ldm_req.tag   = req_tag_q;
  end

  assign ccu_ldm_req_valid    = req_valid_q;

  // Move the unread bound, to the next block's start after a block's last
  // read, and release the command after its last block
  assign rd_cmdq_advance      = req_accept;
  assign rd_cmdq_advance_idx  = req_idx_q;
  assign rd_cmdq_advance_block = req_next_block_q;
  assign rd_cmdq_next_start   = req_next_start_q;
  assign rd_cmdq_release      = req_accept && req_last_q;
  assign rd_cmdq_release_idx  = req_idx_q;
  assign rd_cmdq_null_release = chk_null_move;
  assign rd_cmdq_null_idx     = chk_idx_q;

  // Allocate reorder entries in request order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_wr_q <= '0;
    end else if (chk_move) begin
      rob_wr_q <= rob_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (chk_move) begin
      rob_meta_q[rob_wr_q[ROB_IDX_W-1:0]] <= '{
          info: chk_info_q,
          first: chk_first_q,
          last: chk_block_last_q,
          fill: chk_fill_q
      };
    end
  end

  // Mark entries filled by a response or by an empty command
  for (genvar t = 0; t < CCU_ROB_DEPTH; t++) begin : g_rob
    logic fill_here;
    logic null_here;
    logic pop_here;

    assign fill_here = ldm_ccu_rsp.valid && (ldm_ccu_rsp.tag == ROB_IDX_W'(t));
    assign null_here = chk_null_move && (rob_wr_q[ROB_IDX_W-1:0] == ROB_IDX_W'(t));
    assign pop_here  = rob_pop && (rob_rd_q[ROB_IDX_W-1:0] == ROB_IDX_W'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rob_valid_q[t] <= 1'b0;
      end else if (fill_here || null_here || pop_here) begin
        rob_valid_q[t] <= fill_here || null_here;
      end
    end
  end

  // Keep the block data in a RAM, its head read a cycle ahead
  bmt_rob_ram #(
    .DEPTH(CCU_ROB_DEPTH),
    .WIDTH(CCU_BLOCK_W)
  ) u_rob_ram (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_valid  (ldm_ccu_rsp.valid),
    .fill_idx    (ldm_ccu_rsp.tag),
    .fill_data   (ldm_ccu_rsp.rdata),
    .entry_filled(rob_valid_q),
    .head_idx    (rob_rd_q[ROB_IDX_W-1:0]),
    .head_pop    (rob_pop),
    .head_data   (rob_head_data)
  );

  // Release blocks in order to the fold
  assign rob_pop = rob_valid_q[rob_rd_q[ROB_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_rd_q <= '0;
    end else if (rob_pop) begin
      rob_rd_q <= rob_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_prep_valid_d1 <= 1'b0;
    end else begin
      rd_prep_valid_d1 <= rob_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (rob_pop) begin
      rd_prep_data_d1 <= rob_head_data;
      rd_prep_meta_d1 <= rob_meta_q[rob_rd_q[ROB_IDX_W-1:0]];
    end
  end

  assign rd_all_busy = gen_valid || chk_valid_q || req_valid_q || (rob_count != '0)
                       || rd_prep_valid_d1;

endmodule

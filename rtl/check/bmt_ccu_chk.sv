// Assertions of the CRC and checksum unit

module bmt_ccu_chk
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Queue
  input logic                      push_ex1,
  input logic                      push_guard_ex1,
  input logic [   CCU_COUNT_W-1:0] push_count_ex1,
  input logic [CCU_CMDQ_DEPTH-1:0] cmdq_all_valid,
  input logic [  CCU_CMDQ_IDX_W:0] cmdq_rd_wr_ptr,
  input logic                      rd_cmdq_release,
  input logic [CCU_CMDQ_IDX_W-1:0] rd_cmdq_release_idx,
  input logic                      rd_cmdq_null_release,
  input logic [CCU_CMDQ_IDX_W-1:0] rd_cmdq_null_idx,

  // Memory port
  input logic                         ccu_ldm_req_valid,
  input logic                         ldm_ccu_req_ready,
  input ldm_req_t                     ccu_ldm_req,
  input ldm_rsp_t                     ldm_ccu_rsp,
  input logic                         chk_req_load,
  input logic     [        SEQ_W-1:0] chk_seq,
  input logic                         lsu_ccu_pending_valid,
  input logic     [        SEQ_W-1:0] lsu_ccu_pending_seq,
  input logic     [CCU_ROB_DEPTH-1:0] rob_valid,
  input logic     [      LDM_TAG_W:0] rob_wr,
  input logic     [      LDM_TAG_W:0] rob_rd,

  // Fold step
  input logic                   fold_valid,
  input logic [CCU_BLOCK_W-1:0] fold_acc,
  input logic [CCU_BLOCK_W-1:0] fold_block,
  input logic [CCU_BLOCK_W-1:0] fold_result,
  input logic [  CCU_CRC_W-1:0] fold_poly,

  // Results
  input sreg_wr_t [1:0] ccu_pipe_sreg_wr,
  input logic           ccu_busy,

  // Guard results and the shared vector write
  input logic                           guard_result_valid,
  input logic       [CCU_ELEMENT_W-1:0] guard_result_element,
  input logic                           guard_result_last,
  input logic       [CCU_CTX_IDX_W-1:0] guard_result_ctx,
  input logic                           guard_wr_valid,
  input logic                           vcupd_wr_valid,
  input logic                           ccu_pipe_vwr_due,
  input ccu_uop_t                       pipe_ccu_uop,
  input logic       [  NUM_CRC_CTX-1:0] ccu_pipe_ctx_inuse
);

  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned GUARD_FIFO_W = 5;
  localparam int unsigned GUARD_FIFO_DEPTH = 2 ** GUARD_FIFO_W;

  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [OUTSTANDING_W-1:0] guard_outstanding_q;
  logic                     push_crc;
  logic [CCU_ROB_DEPTH-1:0] rob_allocated;

  // Counts of queued guard commands in issue order, and the next element due
  logic [GUARD_FIFO_DEPTH-1:0][CCU_COUNT_W-1:0] guard_count_q;
  logic [GUARD_FIFO_W:0]                        guard_wr_ptr_q;
  logic [GUARD_FIFO_W:0]                        guard_rd_ptr_q;
  logic [CCU_COUNT_W-1:0]                       guard_head_count;
  logic [CCU_ELEMENT_W-1:0]                     guard_element_q;

  // Remainder of a polynomial modulo x^64 + poly, one bit at a time
  function automatic logic [CCU_CRC_W-1:0] remainder(input logic [2*CCU_BLOCK_W-1:0] value,
                                                     input logic [CCU_CRC_W-1:0] poly);
    logic [CCU_CRC_W-1:0] register;
    logic                 feedback;
    register = '0;
    for (int i = 2 * CCU_BLOCK_W - 1; i >= 0; i--) begin
      feedback = register[CCU_CRC_W-1];
      register = {register[CCU_CRC_W-2:0], value[i]};
      if (feedback) begin
        register = register ^ poly;
      end
    end
    return register;
  endfunction

  // Count scalar-result commands between queueing and result
  assign push_crc = push_ex1 && !push_guard_ex1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (push_crc != ccu_pipe_sreg_wr[0].valid) begin
      outstanding_q <= push_crc ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Count guard commands between queueing and vector write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_outstanding_q <= '0;
    end else if (push_guard_ex1 != guard_wr_valid) begin
      guard_outstanding_q <= push_guard_ex1 ? guard_outstanding_q + 1'b1
                             : guard_outstanding_q - 1'b1;
    end
  end

  // Keep each guard command's block count until its last block's result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_wr_ptr_q <= '0;
    end else if (push_guard_ex1) begin
      guard_wr_ptr_q <= guard_wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_guard_ex1) begin
      guard_count_q[guard_wr_ptr_q[GUARD_FIFO_W-1:0]] <= push_count_ex1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_rd_ptr_q <= '0;
    end else if (guard_result_valid && guard_result_last) begin
      guard_rd_ptr_q <= guard_rd_ptr_q + 1'b1;
    end
  end

  assign guard_head_count = guard_count_q[guard_rd_ptr_q[GUARD_FIFO_W-1:0]];

  // Expect elements 0 to N - 1 in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_element_q <= '0;
    end else if (guard_result_valid) begin
      guard_element_q <= guard_result_last ? '0 : guard_result_element + 1'b1;
    end
  end

  for (genvar t = 0; t < CCU_ROB_DEPTH; t++) begin : g_alloc
    assign rob_allocated[t] = (LDM_TAG_W'(LDM_TAG_W'(t) - rob_rd[LDM_TAG_W-1:0])
                               < LDM_TAG_W'(rob_wr - rob_rd))
                              || ((rob_wr - rob_rd) == (LDM_TAG_W + 1)'(CCU_ROB_DEPTH));
  end

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_ex1 |-> !cmdq_all_valid[cmdq_rd_wr_ptr[CCU_CMDQ_IDX_W-1:0]])
  else $error("command queue overflow");

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_cmdq_release |-> cmdq_all_valid[rd_cmdq_release_idx])
    and (rd_cmdq_null_release |-> cmdq_all_valid[rd_cmdq_null_idx]))
  else $error("command queue underflow");

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_ldm_req_valid && !ldm_ccu_req_ready |=> ccu_ldm_req_valid && $stable(
      ccu_ldm_req
  ))
  else $error("block request changed while waiting");

  request_after_older_stores :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_req_load |-> !lsu_ccu_pending_valid || seq_older(
      chk_seq, lsu_ccu_pending_seq
  ))
  else $error("block read issued before older load-store accesses entered the window");

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldm_ccu_rsp.valid |-> rob_allocated[ldm_ccu_rsp.tag] && !rob_valid[ldm_ccu_rsp.tag])
  else $error("response with a tag that is not outstanding");

  result_has_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_pipe_sreg_wr[0].valid |-> (outstanding_q != '0) || push_crc)
  else $error("result written with no command outstanding");

  guard_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_guard_ex1 |-> (guard_wr_ptr_q - guard_rd_ptr_q) < (GUARD_FIFO_W + 1)'(GUARD_FIFO_DEPTH))
  else $error("more guard commands in flight than the checker tracks");

  guard_write_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) guard_wr_valid |-> guard_outstanding_q != '0)
  else $error("guard write with no guard command outstanding");

  guard_result_has_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_result_valid |-> guard_wr_ptr_q != guard_rd_ptr_q)
  else $error("guard block result with no guard command outstanding");

  guard_element_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_result_valid |-> guard_result_element == guard_element_q)
  else $error("guard block result out of order, lost or repeated");

  guard_last_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_result_valid |-> guard_result_last
                           == ((CCU_COUNT_W'(guard_result_element) + 1'b1) == guard_head_count))
  else $error("guard command closed at the wrong block");

  guard_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) guard_wr_valid |-> $past(
      guard_result_valid && guard_result_last
  ))
  else $error("guard write without the last block's result");

  guard_write_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_result_valid && guard_result_last |=> guard_wr_valid)
  else $error("last guard block result without its write");

  guard_context_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_result_valid |-> ccu_pipe_ctx_inuse[guard_result_ctx])
  else $error("guard command's context not marked in use");

  write_due_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) ccu_pipe_vwr_due |-> ##2 guard_wr_valid)
  else $error("guard write announced but not made");

  write_announced :
  assert property (@(posedge clk) disable iff (!rst_n) guard_wr_valid |-> $past(
      ccu_pipe_vwr_due, 2
  ))
  else $error("guard write not announced two cycles ahead");

  vcupd_held_while_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_pipe_vwr_due |-> !(pipe_ccu_uop.valid && (pipe_ccu_uop.op == OP3_VCUPD)))
  else $error("vcupd issued while a guard write is due");

  vector_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(guard_wr_valid && vcupd_wr_valid))
  else $error("guard write and vcupd write in the same cycle");

  result_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_pipe_sreg_wr[1].valid |-> ccu_pipe_sreg_wr[0].valid
                                  && (ccu_pipe_sreg_wr[1].idx == ccu_pipe_sreg_wr[0].idx + 1'b1))
  else $error("second result without its first");

  idle_means_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ccu_busy |-> (outstanding_q == '0) && (guard_outstanding_q == '0))
  else $error("unit idle with a command that produced no result");

  fold_matches_bitwise :
  assert property (@(posedge clk) disable iff (!rst_n) fold_valid |-> remainder(
      {fold_acc, fold_block}, fold_poly
  ) == remainder(
      {CCU_BLOCK_W'(0), fold_result}, fold_poly
  ))
  else $error("fold step differs from the bitwise remainder");

endmodule

bind bmt_ccu bmt_ccu_chk u_ccu_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .push_ex1             (push_ex1),
  .push_guard_ex1       (guard_ex1 && pipe_all_commit),
  .push_count_ex1       (uop_ex1.count),
  .cmdq_all_valid       (cmdq_all_valid),
  .cmdq_rd_wr_ptr       (cmdq_rd_wr_ptr),
  .rd_cmdq_release      (rd_cmdq_release),
  .rd_cmdq_release_idx  (rd_cmdq_release_idx),
  .rd_cmdq_null_release (rd_cmdq_null_release),
  .rd_cmdq_null_idx     (rd_cmdq_null_idx),
  .ccu_ldm_req_valid    (ccu_ldm_req_valid),
  .ldm_ccu_req_ready    (ldm_ccu_req_ready),
  .ccu_ldm_req          (ccu_ldm_req),
  .ldm_ccu_rsp          (ldm_ccu_rsp),
  .chk_req_load         (u_reader.chk_req_load),
  .chk_seq              (u_reader.chk_seq_q),
  .lsu_ccu_pending_valid(lsu_ccu_pending_valid),
  .lsu_ccu_pending_seq  (lsu_ccu_pending_seq),
  .rob_valid            (u_reader.rob_valid_q),
  .rob_wr               (u_reader.rob_wr_q),
  .rob_rd               (u_reader.rob_rd_q),
  // A checksum-only command does not hold its context, which a cctx may be
  // rewriting while its blocks fold, so only CRC folds are checked
  .fold_valid           (prep_acc_valid_d2 && prep_acc_meta_d2.info.mode[0]),
  .fold_acc             (u_accum.acc_feed),
  .fold_block           (prep_acc_poly_d2),
  .fold_result          (u_accum.acc_next),
  .fold_poly            (ctx_all_kset[prep_acc_meta_d2.info.ctx][bmt_ccu_pkg::K_BARRETT_POLY]),
  .ccu_pipe_sreg_wr     (ccu_pipe_sreg_wr),
  .ccu_busy             (ccu_busy),
  .guard_result_valid   (red_guard_valid_r7),
  .guard_result_element (red_guard_element_r7),
  .guard_result_last    (red_guard_last_r7),
  .guard_result_ctx     (u_reduce.rem_tag_r7.info.ctx),
  .guard_wr_valid       (guard_vrf_wr_valid),
  .vcupd_wr_valid       (vcupd_valid_ex2),
  .ccu_pipe_vwr_due     (ccu_pipe_vwr_due),
  .pipe_ccu_uop         (pipe_ccu_uop),
  .ccu_pipe_ctx_inuse   (ccu_pipe_ctx_inuse)
);

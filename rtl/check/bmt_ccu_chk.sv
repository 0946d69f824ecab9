// Assertions of the CRC and checksum unit

module bmt_ccu_chk
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Queue
  input logic                      push_ex1,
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
  input logic           ccu_busy
);

  localparam int unsigned OUTSTANDING_W = 8;

  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [CCU_ROB_DEPTH-1:0] rob_allocated;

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

  // Count commands between queueing and result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (push_ex1 != ccu_pipe_sreg_wr[0].valid) begin
      outstanding_q <= push_ex1 ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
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
    ccu_pipe_sreg_wr[0].valid |-> (outstanding_q != '0) || push_ex1)
  else $error("result written with no command outstanding");

  result_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_pipe_sreg_wr[1].valid |-> ccu_pipe_sreg_wr[0].valid
                                  && (ccu_pipe_sreg_wr[1].idx == ccu_pipe_sreg_wr[0].idx + 1'b1))
  else $error("second result without its first");

  idle_means_done :
  assert property (@(posedge clk) disable iff (!rst_n) !ccu_busy |-> (outstanding_q == '0))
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
  .fold_valid           (prep_acc_valid_d2),
  .fold_acc             (u_accum.acc_feed),
  .fold_block           (prep_acc_poly_d2),
  .fold_result          (u_accum.acc_next),
  .fold_poly            (ctx_all_kset[prep_acc_meta_d2.info.ctx][K_BARRETT_POLY]),
  .ccu_pipe_sreg_wr     (ccu_pipe_sreg_wr),
  .ccu_busy             (ccu_busy)
);

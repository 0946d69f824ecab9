// DMA tag scoreboard checker

module bmt_tag_chk
  import bmt_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,

  input logic                 issue_id,
  input logic                 dma_id,
  input logic                 dmwait_id,
  input logic [DMA_TAG_W-1:0] tag_id,
  input logic [DMA_TAGS-1:0]  kill_ex1,
  /* verilator lint_off UNUSEDSIGNAL */
  input dma_done_t            done,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [DMA_TAGS-1:0]  pending_q
);

  logic [DMA_TAGS-1:0] set_id;

  always_comb begin
    set_id = '0;
    if (issue_id && dma_id) begin
      set_id[tag_id] = 1'b1;
    end
  end

  // Issue only on an idle tag
  ap_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_id && (dma_id || dmwait_id) |-> !pending_q[tag_id])
  else $error("tag %0d issued while pending", tag_id);

  // Complete only a pending tag
  ap_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) done.valid |-> pending_q[done.tag])
  else $error("completion of idle tag %0d", done.tag);

  // Kill only a tag that is pending
  ap_kill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (kill_ex1 & ~pending_q) == '0)
  else $error("kill of idle tags %b", kill_ex1 & ~pending_q);

  // A kill and a completion never meet on one tag
  ap_kill_done :
  assert property (@(posedge clk) disable iff (!rst_n) done.valid |-> !kill_ex1[done.tag])
  else $error("tag %0d killed and completed together", done.tag);

  for (genvar tag = 0; tag < DMA_TAGS; tag++) begin : g_tag
    // Set by an issuing command
    ap_set :
    assert property (@(posedge clk) disable iff (!rst_n) set_id[tag] |=> pending_q[tag])
    else $error("tag %0d not set by its command", tag);

    // Rise only by an issuing command
    ap_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending_q[tag] && !set_id[tag] |=> !pending_q[tag])
    else $error("tag %0d set without a command", tag);

    // Cleared by its completion or its kill
    ap_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        (done.valid && (done.tag == DMA_TAG_W'(tag))) || kill_ex1[tag] |=> !pending_q[tag])
    else $error("tag %0d not cleared", tag);

    // Fall only by its completion or its kill
    ap_fall :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q[tag] && !(done.valid && (done.tag == DMA_TAG_W'(tag))) && !kill_ex1[tag]
        |=> pending_q[tag])
    else $error("tag %0d cleared without a completion", tag);
  end

endmodule

bind bmt_scoreboard bmt_tag_chk u_tag_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .issue_id  (issue_sb_issue_id),
  .dma_id    (issue_sb_dec_id.s1_dma),
  .dmwait_id (issue_sb_dec_id.s1_dmwait),
  .tag_id    (issue_sb_dec_id.s1_tag),
  .kill_ex1  (issue_sb_kill_tag_ex1),
  .done      (dma_pipe_done),
  .pending_q (sb_all_tag_q)
);

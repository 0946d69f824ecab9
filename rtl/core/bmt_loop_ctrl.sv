// Hardware loop state at issue and commit

module bmt_loop_ctrl
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // Bundle in ID
  input  logic [PC_W-1:0]        issue_loop_pc_id,
  input  ctl_e                   issue_loop_ctl_id,
  input  logic [PC_W-1:0]        issue_loop_offset_id,
  input  logic [LOOP_CNT_W-1:0]  issue_loop_count_id,
  input  logic                   issue_loop_issue_id,
  input  logic                   issue_loop_redirect_id,
  output logic                   loop_issue_at_end_id,
  output logic                   loop_issue_fault_id,
  output logic                   loop_issue_skip_id,
  output logic [PC_W-1:0]        loop_issue_seq_pc_id,
  output loop_state_t            loop_issue_after_id,

  // Commit and kill of the bundle in EX1
  input  logic                   issue_loop_commit_ex1,
  input  logic                   issue_loop_kill_ex1,
  input  loop_state_t            issue_loop_after_ex1,

  // Fetch copy restore
  input  logic                   run_loop_running,
  output logic                   loop_fetch_restore,
  output loop_state_t            loop_fetch_state,

  output loop_state_t            loop_all_arch_q
);

  loop_state_t       issue_q;
  logic              setup_id;
  logic              count_gt1_id;
  logic [PC_W-1:0]   new_last_id;
  loop_entry_t       new_entry_id;
  loop_entry_t       empty_entry;

  assign empty_entry = '0;

  // Match the innermost loop end
  assign loop_issue_at_end_id = (issue_q.depth != '0) && (issue_loop_pc_id == issue_q.inner.last);
  assign count_gt1_id = |issue_q.inner.count[LOOP_CNT_W-1:1];
  assign loop_issue_seq_pc_id = (loop_issue_at_end_id && count_gt1_id) ? issue_q.inner.start
                                                                         : issue_loop_pc_id + PC_W'(1);

  // Check a set-up against the active loops
  assign setup_id = (issue_loop_ctl_id == CTL_LOOP) || (issue_loop_ctl_id == CTL_LOOPI);
  assign new_last_id = issue_loop_pc_id + issue_loop_offset_id;
  assign loop_issue_skip_id = issue_loop_count_id == '0;
  assign loop_issue_fault_id = setup_id
      && ((issue_q.depth == 2'd2) || ((issue_q.depth != '0) && (new_last_id >= issue_q.inner.last)));

  assign new_entry_id.start = issue_loop_pc_id + PC_W'(1);
  assign new_entry_id.last = new_last_id;
  assign new_entry_id.count = issue_loop_count_id;

  // Apply push, pop and the end-of-body count
  always_comb begin
    loop_issue_after_id = issue_q;
    if (setup_id) begin
      if (!loop_issue_skip_id && !loop_issue_fault_id) begin
        loop_issue_after_id.depth = issue_q.depth + 2'd1;
        loop_issue_after_id.inner = new_entry_id;
        loop_issue_after_id.outer = issue_q.inner;
      end
    end else if (issue_loop_ctl_id == CTL_LBRK || (loop_issue_at_end_id && !count_gt1_id)) begin
      if (issue_q.depth != '0) begin
        loop_issue_after_id.depth = issue_q.depth - 2'd1;
        loop_issue_after_id.inner = issue_q.outer;
        loop_issue_after_id.outer = empty_entry;
      end
    end else if (loop_issue_at_end_id) begin
      loop_issue_after_id.inner.count = issue_q.inner.count - {{(LOOP_CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Issue copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (issue_loop_kill_ex1) begin
      issue_q <= loop_all_arch_q;
    end else if (issue_loop_issue_id) begin
      issue_q <= loop_issue_after_id;
    end
  end

  // Architectural copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_all_arch_q <= '0;
    end else if (issue_loop_commit_ex1) begin
      loop_all_arch_q <= issue_loop_after_ex1;
    end
  end

  // Restore the fetch copy on a kill, a redirect and while halted
  assign loop_fetch_restore = issue_loop_kill_ex1 || issue_loop_redirect_id || !run_loop_running;
  always_comb begin
    if (issue_loop_kill_ex1) begin
      loop_fetch_state = loop_all_arch_q;
    end else if (issue_loop_redirect_id) begin
      loop_fetch_state = loop_issue_after_id;
    end else begin
      loop_fetch_state = issue_q;
    end
  end

endmodule

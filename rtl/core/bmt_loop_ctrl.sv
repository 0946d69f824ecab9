// Hardware loop state at issue and commit

module bmt_loop_ctrl
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // Bundle in ID
  input  logic [PC_W-1:0]        issue_loop_pc_id,
  input  logic [PC_W-1:0]        issue_loop_next_id,
  input  logic [PC_W-1:0]        issue_loop_last_id,
  input  ctl_e                   issue_loop_ctl_id,
  input  logic [LOOP_CNT_W-1:0]  issue_loop_count_id,
  input  logic                   issue_loop_redirect_id,
  input  logic                   issue_loop_hold_id,
  output logic                   loop_issue_at_end_id,
  output logic                   loop_issue_fault_id,
  output logic                   loop_issue_skip_id,
  output logic [PC_W-1:0]        loop_issue_seq_pc_id,
  output loop_state_t            loop_issue_after_id,

  // Bundle in EX1
  input  logic                   issue_loop_valid_ex1,
  input  logic                   issue_loop_commit_ex1,
  input  loop_state_t            issue_loop_after_ex1,

  // Fetch copy restore
  input  logic                   run_loop_running,
  output logic                   loop_fetch_restore,
  output loop_state_t            loop_fetch_state,

  output loop_state_t            loop_all_arch
);

  loop_state_t       arch_q;
  loop_state_t       commit_state_q;
  logic              commit_q;
  loop_state_t       issue_state;
  logic              setup_id;
  logic              count_gt1_id;
  loop_entry_t       new_entry_id;
  loop_entry_t       empty_entry;

  assign empty_entry = '0;

  // Apply a commit one cycle late, so the unit fault inputs reach only one flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= issue_loop_commit_ex1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= '0;
    end else if (issue_loop_valid_ex1) begin
      commit_state_q <= issue_loop_after_ex1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arch_q <= '0;
    end else if (commit_q) begin
      arch_q <= commit_state_q;
    end
  end

  assign loop_all_arch = commit_q ? commit_state_q : arch_q;

  // Take the state after the bundle in EX1, or the architectural state when EX1 is empty or killed
  assign issue_state = issue_loop_valid_ex1 ? issue_loop_after_ex1 : loop_all_arch;

  // Match the innermost loop end
  assign loop_issue_at_end_id = (issue_state.depth != '0) && (issue_loop_pc_id == issue_state.inner.last);
  assign count_gt1_id = |issue_state.inner.count[LOOP_CNT_W-1:1];
  assign loop_issue_seq_pc_id = (loop_issue_at_end_id && count_gt1_id) ? issue_state.inner.start
                                                                         : issue_loop_next_id;

  // Check a set-up against the active loops
  assign setup_id = (issue_loop_ctl_id == CTL_LOOP) || (issue_loop_ctl_id == CTL_LOOPI);
  assign loop_issue_skip_id = issue_loop_count_id == '0;
  assign loop_issue_fault_id = setup_id
      && ((issue_state.depth == 2'd2)
          || ((issue_state.depth != '0) && (issue_loop_last_id >= issue_state.inner.last)));

  assign new_entry_id.start = issue_loop_next_id;
  assign new_entry_id.last = issue_loop_last_id;
  assign new_entry_id.count = issue_loop_count_id;

  // Apply push, pop and the end-of-body count
  always_comb begin
    loop_issue_after_id = issue_state;
    if (issue_loop_hold_id) begin
      loop_issue_after_id = issue_state;
    end else if (setup_id) begin
      if (!loop_issue_skip_id && !loop_issue_fault_id) begin
        loop_issue_after_id.depth = issue_state.depth + 2'd1;
        loop_issue_after_id.inner = new_entry_id;
        loop_issue_after_id.outer = issue_state.inner;
      end
    end else if (issue_loop_ctl_id == CTL_LBRK || (loop_issue_at_end_id && !count_gt1_id)) begin
      if (issue_state.depth != '0) begin
        loop_issue_after_id.depth = issue_state.depth - 2'd1;
        loop_issue_after_id.inner = issue_state.outer;
        loop_issue_after_id.outer = empty_entry;
      end
    end else if (loop_issue_at_end_id) begin
      loop_issue_after_id.inner.count = issue_state.inner.count - {{(LOOP_CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Restore the fetch copy on a redirect and while halted
  assign loop_fetch_restore = issue_loop_redirect_id || !run_loop_running;
  assign loop_fetch_state = issue_loop_redirect_id ? loop_issue_after_id : issue_state;

endmodule

// Divergence stack checker

// Checkers look at whole structs and use only some fields, and their reset disables properties
// that the design resets asynchronously
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET

module bmt_lane_chk
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,

  input  logic                                  running,
  input  logic [DIV_DEPTH_W-1:0]                depth_q,
  input  div_stack_t                            stack_q,
  input  logic                                  undo_q,
  input  logic                                  debug_stack_wr,
  input  logic                                  debug_exec_wr,

  // Bundle or step in EX1
  input  logic                                  ex1_valid,
  input  logic                                  ex1_fault,
  input  logic                                  ex1_killed,
  input  logic                                  commit_ex1,
  input  div_op_e                               op_ex1,
  input  logic [NUM_LANES-1:0]                  exec_ex1,
  input  logic [NUM_LANES-1:0]                  exec_q,

  // ID
  input  logic                                  id_valid,
  input  logic [PC_W-1:0]                       id_pc,
  input  logic                                  reconv_id,
  input  logic                                  chain_id,
  input  logic                                  sent_id,
  input  logic                                  act_id,
  input  div_entry_t                            top_view,
  input  div_entry_t                            next_view,
  input  logic [DIV_DEPTH_W-1:0]                depth_view,
  input  logic [PC_W-1:0]                       fetch_join,
  input  logic                                  fetch_second,
  input  logic [PC_W-1:0]                       fetch_second_pc
);

  localparam logic [DIV_DEPTH_W-1:0] FULL = DIV_DEPTH_W'(DIV_DEPTH);

  logic [DIV_DEPTH-1:0][NUM_LANES-1:0] shadow_q;
  logic [DIV_DEPTH_W-1:0]              shadow_depth_q;
  logic [DIV_DEPTH_W-1:0]              top_index;
  logic                                settled;
  logic                                tracking_q;
  logic                                applied_ex1;

  assign top_index = shadow_depth_q - DIV_DEPTH_W'(1);

  // Stop following after a debug write of the stack, and start again once it is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b1;
    end else if (debug_stack_wr) begin
      tracking_q <= 1'b0;
    end else if (depth_q == '0 && !undo_q && !(commit_ex1 && op_ex1 != DIV_NONE)) begin
      tracking_q <= 1'b1;
    end
  end

  // Follow the pushed masks by absolute level, from the EXEC each branch saw at commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      shadow_depth_q <= '0;
    end else if (!tracking_q || debug_stack_wr) begin
      shadow_depth_q <= '0;
    end else if (commit_ex1) begin
      case (op_ex1)
        DIV_PUSH: begin
          shadow_q[shadow_depth_q[2:0]] <= exec_q;
          shadow_depth_q <= shadow_depth_q + DIV_DEPTH_W'(1);
        end
        DIV_PARK: begin
          shadow_q[top_index[2:0]] <= shadow_q[top_index[2:0]] | (exec_q & ~exec_ex1);
        end
        DIV_POP: begin
          shadow_depth_q <= top_index;
        end
        default: begin
        end
      endcase
    end
  end

  // Depth and unused entries
  a_depth_max :
  assert property (@(posedge clk) disable iff (!rst_n) depth_q <= FULL && depth_view <= FULL);

  for (genvar index = 0; index < DIV_DEPTH; index++) begin : g_unused
    a_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        (DIV_DEPTH_W'(index) >= depth_q) |-> (stack_q[index] == '0));
  end

  // A pop restores exactly the mask pushed, with the lanes parked in it
  a_pop_restores :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ex1 && (op_ex1 == DIV_POP) && tracking_q |-> (exec_ex1 == shadow_q[top_index[2:0]]));

  a_pop_restores_exec :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ex1 && (op_ex1 == DIV_POP) |=> (exec_q == $past(
      exec_ex1
  )));

  a_shadow_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking_q && !undo_q && !(ex1_valid && ex1_fault) |-> (shadow_depth_q == depth_q));

  // A write that reaches the stack never pops it empty or pushes it past full
  assign applied_ex1 = ex1_valid && !ex1_killed && !ex1_fault;

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_ex1 && (op_ex1 == DIV_POP) |-> (depth_q != '0));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_ex1 && (op_ex1 == DIV_PUSH) |-> (depth_q < FULL));

  // The prepared matches agree with the stack that ID sees
  assign settled = running && id_valid && !ex1_killed && !(ex1_valid && ex1_fault) && !undo_q;

  a_reconv_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> (reconv_id == ((depth_view != '0) && (id_pc == top_view.join_pc))));

  a_chain_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && reconv_id |-> (chain_id == ((depth_view > DIV_DEPTH_W'(1)) && next_view.second
                                             && (id_pc == next_view.join_pc))));

  a_fetch_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> (fetch_second == ((depth_view != '0) && top_view.second))
                  && (!fetch_second || (fetch_join == top_view.join_pc
                                        && fetch_second_pc == top_view.second_pc)));

  a_sent_switches :
  assert property (@(posedge clk) disable iff (!rst_n) act_id && sent_id |-> top_view.second);

  a_debug_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debug_stack_wr || debug_exec_wr) |-> !running && !ex1_valid && !undo_q);

endmodule

bind bmt_pipe bmt_lane_chk u_lane_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .running         (run_all_running_q),
  .depth_q         (u_lane_ctrl.depth_q),
  .stack_q         (u_lane_ctrl.stack_q),
  .undo_q          (u_lane_ctrl.undo_q),
  .debug_stack_wr  (u_lane_ctrl.debug_depth_wr || u_lane_ctrl.debug_entry_wr),
  .debug_exec_wr   (debug_lane_wr),
  .ex1_valid       (u_issue.ex1_valid_q),
  .ex1_fault       (u_issue.fault_ex1),
  .ex1_killed      (u_issue.ex1_q.killed),
  .commit_ex1      (u_issue.commit_ex1),
  .op_ex1          (u_issue.ex1_q.div_op),
  .exec_ex1        (u_issue.ex1_q.exec_value),
  .exec_q          (lane_all_exec_q),
  .id_valid        (u_issue.id_valid_q),
  .id_pc           (u_issue.id_pc_q),
  .reconv_id       (lane_issue_reconv_id),
  .chain_id        (lane_issue_chain_id),
  .sent_id         (u_issue.sent_q),
  .act_id          (issue_run_act_id),
  .top_view        (lane_issue_top_id),
  .next_view       (lane_issue_next_id),
  .depth_view      (lane_issue_depth_id),
  .fetch_join      (lane_fetch_join_q),
  .fetch_second    (lane_fetch_second_q),
  .fetch_second_pc (lane_fetch_second_pc_q)
);

// Divergence stack restores the masks it pushed

module bmt_lane_stack_prop
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 apply_ex1,
  input  div_op_e              op_ex1,
  input  div_entry_t           entry_ex1,
  input  logic                 fault_ex1,
  input  logic                 commit_exec_ex1,
  input  logic [NUM_LANES-1:0] exec_ex1,
  input  logic                 load_id,
  input  logic [PC_W-1:0]      pc_if,
  input  logic [PC_W-1:0]      pc_id,
  input  logic [PC_W-1:0]      join_id,
  input  logic                 push_id,
  input  div_entry_t           push_entry_id,
  input  logic                 pop_id,
  input  logic                 switch_id,
  input  logic                 debug_exec_wr,
  input  logic [NUM_LANES-1:0] debug_exec,
  input  logic                 debug_stack_wr,
  input  logic [4:0]           debug_idx,
  input  logic [63:0]          debug_wdata,
  input  logic [VBYTES-1:0]    mask_id
);

  localparam logic [DIV_DEPTH_W-1:0] FULL = DIV_DEPTH_W'(DIV_DEPTH);

  logic                                reconv;
  logic                                chain;
  div_entry_t                          top_view;
  div_entry_t                          next_view;
  logic [DIV_DEPTH_W-1:0]              depth_view;
  logic                                join_top;
  logic [PC_W-1:0]                     fetch_join;
  logic                                fetch_second;
  logic [PC_W-1:0]                     fetch_second_pc;
  logic [63:0]                         debug_rdata;
  logic                                debug_busy;
  logic [NUM_LANES-1:0]                exec_view;
  logic [NUM_LANES-1:0]                mask_lanes;
  logic [NUM_LANES-1:0]                any_lanes;
  logic [NUM_LANES-1:0]                all_lanes;
  logic                                any_id;
  logic                                all_id;
  logic [NUM_LANES-1:0]                exec_q;
  logic [DIV_DEPTH-1:0][NUM_LANES-1:0] shadow_q;
  logic [DIV_DEPTH_W-1:0]              shadow_depth_q;
  logic                                tracking_q;
  logic                                commit;
  logic                                initialized_q;

  // The proof starts from the first cycle only
  initial initialized_q = 1'b0;

  bmt_lane_ctrl u_lane_ctrl (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .issue_lane_pend_ex1      (commit_exec_ex1),
    .issue_lane_commit_ex1    (commit_exec_ex1),
    .issue_lane_exec_ex1      (exec_ex1),
    .issue_lane_apply_ex1     (apply_ex1),
    .issue_lane_op_ex1        (op_ex1),
    .issue_lane_entry_ex1     (entry_ex1),
    .issue_lane_fault_ex1     (fault_ex1),
    .issue_lane_load_id       (load_id),
    .fetch_lane_pc_if         (pc_if),
    .issue_lane_pc_id         (pc_id),
    .issue_lane_join_id       (join_id),
    .issue_lane_push_id       (push_id),
    .issue_lane_push_entry_id (push_entry_id),
    .issue_lane_pop_id        (pop_id),
    .issue_lane_switch_id     (switch_id),
    .lane_issue_reconv_id     (reconv),
    .lane_issue_chain_id      (chain),
    .lane_issue_top_id        (top_view),
    .lane_issue_next_id       (next_view),
    .lane_issue_depth_id      (depth_view),
    .lane_issue_join_top_id   (join_top),
    .lane_fetch_join_q        (fetch_join),
    .lane_fetch_second_q      (fetch_second),
    .lane_fetch_second_pc_q   (fetch_second_pc),
    .debug_lane_wr            (debug_exec_wr),
    .debug_lane_exec          (debug_exec),
    .debug_lane_stack_wr      (debug_stack_wr),
    .debug_lane_stack_idx     (debug_idx),
    .debug_lane_stack_wdata   (debug_wdata),
    .lane_debug_stack_rdata   (debug_rdata),
    .lane_debug_busy          (debug_busy),
    .vrf_lane_mask_id         (mask_id),
    .lane_issue_exec_id       (exec_view),
    .lane_issue_mask_lanes_id (mask_lanes),
    .lane_issue_any_lanes_id  (any_lanes),
    .lane_issue_all_lanes_id  (all_lanes),
    .lane_issue_any_id        (any_id),
    .lane_issue_all_id        (all_id),
    .lane_all_exec_q          (exec_q)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Use the stack as issue does: an update in EX1 never pushes a full stack or takes from an
  // empty one, a switch needs a second path, a faulting bundle halts the core, and debug
  // writes come only while nothing is in flight
  always_comb begin
    if (apply_ex1 && op_ex1 == DIV_PUSH) begin
      assume (u_lane_ctrl.depth_q < FULL);
    end
    if (apply_ex1 && op_ex1 inside {DIV_POP, DIV_PARK, DIV_SWITCH}) begin
      assume (u_lane_ctrl.depth_q != '0);
    end
    if (apply_ex1 && op_ex1 == DIV_SWITCH) begin
      assume (u_lane_ctrl.stack_q[0].second);
    end
    if (u_lane_ctrl.undo_q) begin
      assume (!apply_ex1);
    end
    if (debug_stack_wr || debug_exec_wr) begin
      assume (!apply_ex1 && !u_lane_ctrl.undo_q);
    end
  end

  assign commit = apply_ex1 && !fault_ex1;

  // Follow the restore mask of every level, with parked lanes ORed in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b1;
    end else if (debug_stack_wr) begin
      tracking_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      shadow_depth_q <= '0;
    end else if (commit) begin
      case (op_ex1)
        DIV_PUSH: begin
          shadow_q[shadow_depth_q[2:0]] <= entry_ex1.restore;
          shadow_depth_q <= shadow_depth_q + DIV_DEPTH_W'(1);
        end
        DIV_PARK: begin
          shadow_q[3'(shadow_depth_q - DIV_DEPTH_W'(1))] <= shadow_q[3'(shadow_depth_q - DIV_DEPTH_W'(1))]
              | entry_ex1.restore;
        end
        DIV_POP: begin
          shadow_q[3'(shadow_depth_q - DIV_DEPTH_W'(1))] <= '0;
          shadow_depth_q <= shadow_depth_q - DIV_DEPTH_W'(1);
        end
        default: begin
        end
      endcase
    end
  end

  // Check depth, unused entries and every restore mask
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert (u_lane_ctrl.depth_q <= FULL);
      assert (depth_view <= FULL);
      for (int index = 0; index < DIV_DEPTH; index++) begin
        if (DIV_DEPTH_W'(index) >= u_lane_ctrl.depth_q) begin
          assert (u_lane_ctrl.stack_q[index] == '0);
        end
      end
      if (tracking_q && !u_lane_ctrl.undo_q) begin
        assert (u_lane_ctrl.depth_q == shadow_depth_q);
        for (int level = 0; level < DIV_DEPTH; level++) begin
          if (DIV_DEPTH_W'(level) < shadow_depth_q) begin
            assert (u_lane_ctrl.stack_q[3'(shadow_depth_q - DIV_DEPTH_W'(1) - DIV_DEPTH_W'(level))].restore
                    == shadow_q[level]);
          end
        end
      end
      if (tracking_q && !u_lane_ctrl.undo_q && !apply_ex1 && shadow_depth_q != '0) begin
        assert (top_view.restore == shadow_q[3'(shadow_depth_q - DIV_DEPTH_W'(1))]);
      end
    end
  end

endmodule

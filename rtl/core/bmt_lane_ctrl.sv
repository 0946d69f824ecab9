// Lane control and divergence stack

module bmt_lane_ctrl
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // EXEC write of the bundle in EX1
  input  logic                   issue_lane_pend_ex1,
  input  logic                   issue_lane_commit_ex1,
  input  logic [NUM_LANES-1:0]   issue_lane_exec_ex1,

  // Stack update of the bundle in EX1
  input  logic                   issue_lane_apply_ex1,
  input  div_op_e                issue_lane_op_ex1,
  input  div_entry_t             issue_lane_entry_ex1,
  input  logic                   issue_lane_fault_ex1,

  // Reconvergence check of the bundle entering or staying in ID
  input  logic                   issue_lane_load_id,
  input  logic [PC_W-1:0]        fetch_lane_pc_if,
  input  logic [PC_W-1:0]        issue_lane_pc_id,
  input  logic [PC_W-1:0]        issue_lane_join_id,
  input  logic                   issue_lane_push_id,
  input  div_entry_t             issue_lane_push_entry_id,
  input  logic                   issue_lane_pop_id,
  input  logic                   issue_lane_switch_id,
  output logic                   lane_issue_reconv_id,
  output logic                   lane_issue_chain_id,
  output div_entry_t             lane_issue_top_id,
  output div_entry_t             lane_issue_next_id,
  output logic [DIV_DEPTH_W-1:0] lane_issue_depth_id,
  output logic                   lane_issue_join_top_id,

  // Top entry for the switch made in IF
  output logic [PC_W-1:0]        lane_fetch_join_q,
  output logic                   lane_fetch_second_q,
  output logic [PC_W-1:0]        lane_fetch_second_pc_q,

  // Debug access while halted
  input  logic                   debug_lane_wr,
  input  logic [NUM_LANES-1:0]   debug_lane_exec,
  input  logic                   debug_lane_stack_wr,
  input  logic [4:0]             debug_lane_stack_idx,
  // Reserved bits of an entry are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [63:0]            debug_lane_stack_wdata,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [63:0]            lane_debug_stack_rdata,
  output logic                   lane_debug_busy,

  // Slot-0 mask operand in ID
  input  logic [VBYTES-1:0]      vrf_lane_mask_id,
  output logic [NUM_LANES-1:0]   lane_issue_exec_id,
  output logic [NUM_LANES-1:0]   lane_issue_mask_lanes_id,
  output logic [NUM_LANES-1:0]   lane_issue_any_lanes_id,
  output logic [NUM_LANES-1:0]   lane_issue_all_lanes_id,
  output logic                   lane_issue_any_id,
  output logic                   lane_issue_all_id,

  output logic [NUM_LANES-1:0]   lane_all_exec_q
);

  localparam logic [DIV_DEPTH_W-1:0] DEPTH_ONE = DIV_DEPTH_W'(1);
  localparam logic [DIV_DEPTH_W-1:0] DEPTH_FULL = DIV_DEPTH_W'(DIV_DEPTH);

  div_stack_t                  stack_q;
  div_stack_t                  stack_d;
  logic [DIV_DEPTH_W-1:0]      depth_q;
  logic [DIV_DEPTH_W-1:0]      depth_d;
  logic                        stack_en;
  logic                        undo_q;
  div_op_e                     undo_op_q;
  div_entry_t                  undo_entry_q;
  div_entry_t                  top_view;
  div_entry_t                  next_view;
  div_entry_t                  third_view;
  logic [DIV_DEPTH_W-1:0]      depth_view;
  // Masks of the entries after ID are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  div_entry_t                  top_after;
  div_entry_t                  next_after;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DIV_DEPTH_W-1:0]      depth_after;
  logic                        some_after;
  logic                        two_after;
  logic [PC_W-1:0]             pc_after;
  logic                        reconv_q;
  logic                        chain_q;
  logic [DIV_DEPTH_W-1:0]      debug_depth;
  div_entry_t                  debug_entry;
  logic                        debug_depth_wr;
  logic                        debug_entry_wr;

  // The entry shifted out is dropped in both directions
  /* verilator lint_off UNUSEDSIGNAL */

  // Move every entry one index down and put the new one on top
  function automatic div_stack_t push_stack(input div_stack_t stack, input div_entry_t entry);
    return {stack[DIV_DEPTH-2:0], entry};
  endfunction

  // Move every entry one index up, clearing the bottom one
  function automatic div_stack_t pop_stack(input div_stack_t stack);
    return {div_entry_t'('0), stack[DIV_DEPTH-1:1]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Take bit 4i of the mask for lane i, and the any and all of its four bits
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_issue_mask_lanes_id[lane] = vrf_lane_mask_id[4*lane];
      lane_issue_any_lanes_id[lane] = |vrf_lane_mask_id[4*lane+:4];
      lane_issue_all_lanes_id[lane] = &vrf_lane_mask_id[4*lane+:4];
    end
  end

  // Forward an EXEC write still in EX1, the next bundle must see it
  assign lane_issue_exec_id = issue_lane_pend_ex1 ? issue_lane_exec_ex1 : lane_all_exec_q;

  assign lane_issue_any_id = |(lane_issue_exec_id & lane_issue_mask_lanes_id);
  assign lane_issue_all_id = &(~lane_issue_exec_id | lane_issue_mask_lanes_id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_all_exec_q <= '1;
    end else if (issue_lane_commit_ex1) begin
      lane_all_exec_q <= issue_lane_exec_ex1;
    end else if (debug_lane_wr) begin
      lane_all_exec_q <= debug_lane_exec;
    end
  end

  // Unpack a debug write of one entry
  assign debug_entry.join_pc = debug_lane_stack_wdata[11:0];
  assign debug_entry.second = debug_lane_stack_wdata[15];
  assign debug_entry.second_pc = debug_lane_stack_wdata[27:16];
  assign debug_entry.restore = debug_lane_stack_wdata[47:32];
  assign debug_entry.second_mask = debug_lane_stack_wdata[63:48];
  assign debug_depth = debug_lane_stack_wdata[DIV_DEPTH_W-1:0];

  assign debug_depth_wr = debug_lane_stack_wr && (debug_lane_stack_idx == 5'(DIV_DBG_DEPTH_IDX))
      && (debug_depth <= DEPTH_FULL);
  assign debug_entry_wr = debug_lane_stack_wr && (debug_lane_stack_idx < 5'(DIV_DEPTH))
      && (5'(debug_lane_stack_idx) < 5'(depth_q));

  // Apply the bundle in EX1 before its unit faults are known, and undo it in the next cycle
  // when it faulted. The stack enables then come from flops only, and a faulting bundle halts
  // the core, so nothing reads the stack before the undo.
  always_comb begin
    stack_d = stack_q;
    depth_d = depth_q;
    if (undo_q) begin
      case (undo_op_q)
        DIV_PUSH: begin
          stack_d = pop_stack(stack_q);
          depth_d = depth_q - DEPTH_ONE;
        end
        DIV_POP: begin
          stack_d = push_stack(stack_q, undo_entry_q);
          depth_d = depth_q + DEPTH_ONE;
        end
        default: begin
          stack_d[0] = undo_entry_q;
        end
      endcase
    end else if (issue_lane_apply_ex1) begin
      case (issue_lane_op_ex1)
        DIV_PUSH: begin
          stack_d = push_stack(stack_q, issue_lane_entry_ex1);
          depth_d = depth_q + DEPTH_ONE;
        end
        DIV_POP: begin
          stack_d = pop_stack(stack_q);
          depth_d = depth_q - DEPTH_ONE;
        end
        DIV_PARK: begin
          stack_d[0].restore = stack_q[0].restore | issue_lane_entry_ex1.restore;
        end
        DIV_SWITCH: begin
          stack_d[0].second = 1'b0;
          stack_d[0].second_pc = '0;
          stack_d[0].second_mask = '0;
        end
        default: begin
        end
      endcase
    end else if (debug_depth_wr) begin
      for (int index = 0; index < DIV_DEPTH; index++) begin
        if (DIV_DEPTH_W'(index) >= debug_depth) begin
          stack_d[index] = '0;
        end
      end
      depth_d = debug_depth;
    end else if (debug_entry_wr) begin
      stack_d[debug_lane_stack_idx[2:0]] = debug_entry;
    end
  end

  assign stack_en = undo_q || (issue_lane_apply_ex1 && (issue_lane_op_ex1 != DIV_NONE))
      || debug_depth_wr || debug_entry_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_q <= '0;
      depth_q <= '0;
    end else if (stack_en) begin
      stack_q <= stack_d;
      depth_q <= depth_d;
    end
  end

  // Keep what the undo needs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undo_q <= 1'b0;
    end else begin
      undo_q <= issue_lane_apply_ex1 && (issue_lane_op_ex1 != DIV_NONE) && issue_lane_fault_ex1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undo_op_q <= DIV_NONE;
      undo_entry_q <= '0;
    end else if (issue_lane_apply_ex1) begin
      undo_op_q <= issue_lane_op_ex1;
      undo_entry_q <= stack_q[0];
    end
  end

  assign lane_debug_busy = undo_q;

  // Stack as ID sees it, with the bundle in EX1 applied
  always_comb begin
    top_view = stack_q[0];
    next_view = stack_q[1];
    third_view = stack_q[2];
    depth_view = depth_q;
    if (issue_lane_apply_ex1) begin
      case (issue_lane_op_ex1)
        DIV_PUSH: begin
          top_view = issue_lane_entry_ex1;
          next_view = stack_q[0];
          third_view = stack_q[1];
          depth_view = depth_q + DEPTH_ONE;
        end
        DIV_POP: begin
          top_view = stack_q[1];
          next_view = stack_q[2];
          third_view = stack_q[3];
          depth_view = depth_q - DEPTH_ONE;
        end
        DIV_PARK: begin
          top_view.restore = stack_q[0].restore | issue_lane_entry_ex1.restore;
        end
        DIV_SWITCH: begin
          top_view.second = 1'b0;
          top_view.second_pc = '0;
          top_view.second_mask = '0;
        end
        default: begin
        end
      endcase
    end
  end

  assign lane_issue_top_id = top_view;
  assign lane_issue_next_id = next_view;
  assign lane_issue_depth_id = depth_view;
  assign lane_issue_join_top_id = (depth_view != '0) && (issue_lane_join_id == top_view.join_pc);

  // Apply what ID does this cycle, giving the top two entries the next ID bundle sees
  always_comb begin
    top_after = top_view;
    next_after = next_view;
    depth_after = depth_view;
    if (issue_lane_push_id) begin
      top_after = issue_lane_push_entry_id;
      next_after = top_view;
      depth_after = depth_view + DEPTH_ONE;
    end else if (issue_lane_pop_id) begin
      top_after = next_view;
      next_after = third_view;
      depth_after = depth_view - DEPTH_ONE;
    end else if (issue_lane_switch_id) begin
      top_after.second = 1'b0;
    end
  end

  assign some_after = depth_after != '0;
  assign two_after = depth_after > DEPTH_ONE;
  assign pc_after = issue_lane_load_id ? fetch_lane_pc_if : issue_lane_pc_id;

  // Register the reconvergence match of the next ID bundle, so that ID starts from a flop. The
  // chain bit says that the entry below the top also joins there and has a path to run, so a pop
  // can send fetch to that path at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reconv_q <= 1'b0;
      chain_q <= 1'b0;
    end else begin
      reconv_q <= some_after && (pc_after == top_after.join_pc);
      chain_q <= two_after && next_after.second && (pc_after == next_after.join_pc);
    end
  end

  // Keep a copy of the top entry for the switch made in IF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_fetch_join_q <= '0;
      lane_fetch_second_q <= 1'b0;
      lane_fetch_second_pc_q <= '0;
    end else begin
      lane_fetch_join_q <= top_after.join_pc;
      lane_fetch_second_q <= some_after && top_after.second;
      lane_fetch_second_pc_q <= top_after.second_pc;
    end
  end

  assign lane_issue_reconv_id = reconv_q;
  assign lane_issue_chain_id = chain_q;

  // Read one entry or the depth
  always_comb begin
    lane_debug_stack_rdata = '0;
    if (debug_lane_stack_idx == 5'(DIV_DBG_DEPTH_IDX)) begin
      lane_debug_stack_rdata[DIV_DEPTH_W-1:0] = depth_q;
    end else if (debug_lane_stack_idx < 5'(DIV_DEPTH)) begin
      lane_debug_stack_rdata[11:0] = stack_q[debug_lane_stack_idx[2:0]].join_pc;
      lane_debug_stack_rdata[15] = stack_q[debug_lane_stack_idx[2:0]].second;
      lane_debug_stack_rdata[27:16] = stack_q[debug_lane_stack_idx[2:0]].second_pc;
      lane_debug_stack_rdata[47:32] = stack_q[debug_lane_stack_idx[2:0]].restore;
      lane_debug_stack_rdata[63:48] = stack_q[debug_lane_stack_idx[2:0]].second_mask;
    end
  end

endmodule

// Lane control

module bmt_lane_ctrl
  import bmt_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  // EXEC write of the bundle in EX1
  input  logic                 issue_lane_pend_ex1,
  input  logic                 issue_lane_commit_ex1,
  input  logic [NUM_LANES-1:0] issue_lane_exec_ex1,

  // Debug write while halted
  input  logic                 debug_lane_wr,
  input  logic [NUM_LANES-1:0] debug_lane_exec,

  // Slot-0 mask operand in ID
  input  logic [VBYTES-1:0]    vrf_lane_mask_id,
  output logic [NUM_LANES-1:0] lane_issue_exec_id,
  output logic [NUM_LANES-1:0] lane_issue_mask_lanes_id,
  output logic                 lane_issue_any_id,
  output logic                 lane_issue_all_id,

  output logic [NUM_LANES-1:0] lane_all_exec_q
);

  // Take bit 4i of the mask for lane i
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_issue_mask_lanes_id[lane] = vrf_lane_mask_id[4*lane];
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

endmodule

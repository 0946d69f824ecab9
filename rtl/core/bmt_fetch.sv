// Instruction fetch

module bmt_fetch
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,

  // Run control
  input  logic              run_fetch_running,
  input  logic              run_fetch_restart,
  input  logic [PC_W-1:0]   run_fetch_pc,

  // Issue
  input  logic              issue_fetch_take_id,
  input  logic              issue_fetch_redirect_id,
  input  logic [PC_W-1:0]   issue_fetch_target_id,
  output logic              fetch_issue_valid_if,
  output logic [PC_W-1:0]   fetch_issue_pc_if,
  output logic [PC_W-1:0]   fetch_issue_next_if,
  output logic [PC_W-1:0]   fetch_issue_target_if,
  output logic [PC_W-1:0]   fetch_issue_skip_if,
  output logic [PC_W-1:0]   fetch_issue_join_if,
  output bundle_t           fetch_issue_bundle_if,

  // Switch to the second path at the top entry's join
  input  logic              issue_fetch_stack_busy_id,
  input  logic [PC_W-1:0]   lane_fetch_join_q,
  input  logic              lane_fetch_second_q,
  input  logic [PC_W-1:0]   lane_fetch_second_pc_q,
  output logic              fetch_issue_switch_if,

  // Loop copy restore
  input  logic              loop_fetch_restore,
  input  loop_state_t       loop_fetch_state,

  // Host access while halted
  input  imem_req_t         host_pipe_imem_req,
  output logic              pipe_host_imem_ready,
  output logic              pipe_host_imem_rvalid,
  output logic [63:0]       pipe_host_imem_rdata
);

  localparam int unsigned IMEM_BE_W = BUNDLE_W / 8;
  localparam int unsigned HALF_W = BUNDLE_W / 2;

  logic                   if_valid_q;
  logic [PC_W-1:0]        if_pc_q;
  loop_state_t            spec_q;
  logic [BUNDLE_W-1:0]    imem_rdata;
  logic [5:0]             op0_if;
  logic                   jump_if;
  logic                   diverge_if;
  logic [PC_W-1:0]        offset_if;
  logic [PC_W-1:0]        target_if;
  logic [PC_W-1:0]        join_if;
  logic [PC_W-1:0]        next_if;
  logic                   loop_end_if;
  logic                   loop_wrap_if;
  logic                   switch_if;
  logic                   jump_taken_if;
  logic [PC_W-1:0]        early_pc_if;
  logic [PC_W-1:0]        pred_pc_if;
  logic                   advance_if;
  logic                   read_valid;
  logic [PC_W-1:0]        read_pc;
  logic                   host_accept;
  logic                   ram_en;
  logic                   ram_we;
  logic [PC_W-1:0]        ram_addr;
  logic [IMEM_BE_W-1:0]   ram_be;
  logic                   host_rvalid_q;
  logic                   host_half_q;

  // Predecode slot 0
  assign op0_if = imem_rdata[31:26];
  assign diverge_if = (op0_if == OP0_DBANY) || (op0_if == OP0_DBALL);
  assign jump_if = (op0_if == OP0_JMP) || (op0_if == OP0_JAL)
      || ((op0_if[5:3] == 3'b010) && imem_rdata[15])
      || (diverge_if && imem_rdata[24]);

  // Sign-extend the 11-bit divergent target, only the top offset bit differs
  assign offset_if = {diverge_if ? imem_rdata[10] : imem_rdata[11], imem_rdata[10:0]};
  assign target_if = if_pc_q + offset_if;

  // Add the join offset for ID, off the next-fetch path
  assign join_if = if_pc_q + {{2{imem_rdata[20]}}, imem_rdata[20:11]};
  assign next_if = if_pc_q + PC_W'(1);

  // Compare against the innermost loop end
  assign loop_end_if = (spec_q.depth != '0) && (if_pc_q == spec_q.inner.last);
  assign loop_wrap_if = loop_end_if && (|spec_q.inner.count[LOOP_CNT_W-1:1]);

  // Compare against the top entry's join, from flops like the loop end. A bundle there that
  // has a second path is skipped, and ID takes the switch when the bundle arrives marked. A
  // bundle in ID that may change the stack holds this off, ID then makes the switch itself.
  assign switch_if = lane_fetch_second_q && (if_pc_q == lane_fetch_join_q) && !issue_fetch_stack_busy_id;

  // Keep the late predecode select last
  assign jump_taken_if = jump_if && !switch_if;
  assign early_pc_if = switch_if ? lane_fetch_second_pc_q : (loop_wrap_if ? spec_q.inner.start : next_if);
  assign pred_pc_if = jump_taken_if ? target_if : early_pc_if;

  // Choose the next read
  assign advance_if = run_fetch_running && if_valid_q && issue_fetch_take_id;
  assign read_valid = run_fetch_restart || issue_fetch_redirect_id || advance_if;
  always_comb begin
    if (run_fetch_restart) begin
      read_pc = run_fetch_pc;
    end else if (issue_fetch_redirect_id) begin
      read_pc = issue_fetch_target_id;
    end else begin
      read_pc = pred_pc_if;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if_valid_q <= 1'b0;
      if_pc_q <= '0;
    end else if (read_valid) begin
      if_valid_q <= 1'b1;
      if_pc_q <= read_pc;
    end else if (!run_fetch_running) begin
      if_valid_q <= 1'b0;
    end
  end

  // Fetch copy of the loop state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_q <= '0;
    end else if (loop_fetch_restore) begin
      spec_q <= loop_fetch_state;
    end else if (advance_if && !jump_if && !switch_if && loop_end_if) begin
      if (loop_wrap_if) begin
        spec_q.inner.count <= spec_q.inner.count - {{(LOOP_CNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        spec_q.depth <= spec_q.depth - 2'd1;
        spec_q.inner <= spec_q.outer;
        spec_q.outer <= '0;
      end
    end
  end

  // Host access only while halted
  assign host_accept = host_pipe_imem_req.valid && !run_fetch_running && !run_fetch_restart;
  assign pipe_host_imem_ready = host_accept;

  assign ram_en = read_valid || host_accept;
  assign ram_we = host_accept && host_pipe_imem_req.write;
  assign ram_addr = host_accept ? host_pipe_imem_req.addr[PC_W:1] : read_pc;
  assign ram_be = host_pipe_imem_req.addr[0] ? {host_pipe_imem_req.strb, 8'd0}
                                             : {8'd0, host_pipe_imem_req.strb};

  bmt_ram_sp #(
    .DEPTH (IMEM_DEPTH),
    .WIDTH (BUNDLE_W)
  ) u_imem (
    .clk   (clk),
    .en    (ram_en),
    .we    (ram_we),
    .addr  (ram_addr),
    .be    (ram_be),
    .wdata ({host_pipe_imem_req.wdata, host_pipe_imem_req.wdata}),
    .rdata (imem_rdata)
  );

  // Return host reads one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rvalid_q <= 1'b0;
      host_half_q <= 1'b0;
    end else begin
      host_rvalid_q <= host_accept && !host_pipe_imem_req.write;
      if (host_accept) begin
        host_half_q <= host_pipe_imem_req.addr[0];
      end
    end
  end

  assign pipe_host_imem_rvalid = host_rvalid_q;
  assign pipe_host_imem_rdata = host_half_q ? imem_rdata[BUNDLE_W-1:HALF_W] : imem_rdata[HALF_W-1:0];

  assign fetch_issue_valid_if = if_valid_q && run_fetch_running;
  assign fetch_issue_pc_if = if_pc_q;
  assign fetch_issue_next_if = next_if;
  assign fetch_issue_target_if = target_if;
  assign fetch_issue_skip_if = target_if + PC_W'(1);
  assign fetch_issue_join_if = join_if;
  assign fetch_issue_switch_if = switch_if;
  assign fetch_issue_bundle_if = imem_rdata;

endmodule

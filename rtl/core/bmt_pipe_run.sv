// Pipeline run state

module bmt_pipe_run
  import bmt_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  // Host requests
  input  logic                 host_pipe_start,
  input  logic                 host_pipe_step,
  input  logic                 host_pipe_stop,
  input  logic                 host_pipe_pc_load,
  input  logic [PC_W-1:0]      host_pipe_pc,
  input  logic [1:0]           host_pipe_bp_en,
  input  logic [1:0][PC_W-1:0] host_pipe_bp_pc,
  input  logic                 debug_run_pc_wr,
  input  logic [PC_W-1:0]      debug_run_pc,

  // Bundle in ID
  input  logic                 issue_run_valid_id,
  input  logic [PC_W-1:0]      issue_run_pc_id,
  input  logic                 issue_run_issue_id,
  input  logic                 issue_run_act_id,
  input  logic                 issue_run_halt_id,
  input  logic [PC_W-1:0]      issue_run_next_pc_id,
  output logic                 run_issue_bp_id,
  output logic                 run_issue_step_q,

  // Bundle in EX1
  input  fault_rec_t           issue_run_fault_ex1,
  input  logic                 issue_run_commit_ex1,
  input  logic                 issue_run_halt_ex1,
  input  logic                 issue_run_step_ex1,

  // Fetch
  output logic                 run_all_running_q,
  output logic                 run_fetch_restart,
  output logic [PC_W-1:0]      run_fetch_pc_q,

  output logic                 pipe_host_running,
  output logic [PC_W-1:0]      pipe_host_pc,
  output run_event_t           pipe_host_event,
  output fault_rec_t           pipe_host_fault
);

  typedef enum logic [1:0] {
    RUN_HALTED = 2'd0,
    RUN_FREE   = 2'd1,
    RUN_STEP   = 2'd2
  } run_state_e;

  run_state_e  state_q;
  run_state_e  state_d;
  logic        exempt_q;
  logic [1:0]  bp_match_id;
  logic        fault_ex1;
  logic        stop_now;
  run_event_t  event_d;

  assign fault_ex1 = issue_run_fault_ex1.valid;
  assign run_all_running_q = state_q != RUN_HALTED;
  assign run_issue_step_q = state_q == RUN_STEP;

  // Match breakpoints, the first bundle after a start is exempt
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      bp_match_id[index] = host_pipe_bp_en[index] && (host_pipe_bp_pc[index] == issue_run_pc_id);
    end
  end
  assign run_issue_bp_id = run_all_running_q && issue_run_valid_id && !exempt_q && (|bp_match_id);

  // Start, step and stop; a fault in the same cycle still wins through state_d
  assign run_fetch_restart = !run_all_running_q && (host_pipe_start || host_pipe_step);
  assign stop_now = host_pipe_stop || run_issue_bp_id
      || (issue_run_issue_id && (issue_run_halt_id || state_q == RUN_STEP));

  always_comb begin
    state_d = state_q;
    if (fault_ex1) begin
      state_d = RUN_HALTED;
    end else if (run_fetch_restart) begin
      state_d = host_pipe_step ? RUN_STEP : RUN_FREE;
    end else if (run_all_running_q && stop_now) begin
      state_d = RUN_HALTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RUN_HALTED;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exempt_q <= 1'b0;
    end else if (run_fetch_restart) begin
      exempt_q <= 1'b1;
    end else if (issue_run_issue_id) begin
      exempt_q <= 1'b0;
    end
  end

  // Track the next bundle to issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_fetch_pc_q <= '0;
    end else if (fault_ex1) begin
      run_fetch_pc_q <= issue_run_fault_ex1.pc;
    end else if (issue_run_issue_id || issue_run_act_id) begin
      run_fetch_pc_q <= issue_run_next_pc_id;
    end else if (!run_all_running_q && host_pipe_pc_load) begin
      run_fetch_pc_q <= host_pipe_pc;
    end else if (!run_all_running_q && debug_run_pc_wr) begin
      run_fetch_pc_q <= debug_run_pc;
    end
  end

  // Report events one cycle later, together with the halted state
  assign event_d.halt_instr = issue_run_commit_ex1 && issue_run_halt_ex1;
  assign event_d.fault = fault_ex1;
  assign event_d.bp_hit = run_issue_bp_id && !fault_ex1;
  assign event_d.bp_idx = !bp_match_id[0];
  assign event_d.step_done = issue_run_step_ex1 && (issue_run_commit_ex1 || fault_ex1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_host_event <= '0;
      pipe_host_fault <= '0;
    end else begin
      pipe_host_event <= event_d;
      pipe_host_fault <= issue_run_fault_ex1;
    end
  end

  assign pipe_host_running = run_all_running_q;
  assign pipe_host_pc = run_fetch_pc_q;

endmodule

// EX1 stage and commit

module bmt_issue_commit
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Bundle leaving ID
  input  logic                                 issue_commit_load_id,
  input  logic                                 issue_commit_valid_id,
  input  ex1_t                                 issue_commit_record_id,
  output logic                                 commit_issue_valid_ex1,
  output ex1_t                                 commit_issue_record_ex1,
  output logic                                 commit_issue_fault_ex1,
  output logic                                 commit_issue_commit_ex1,
  output logic                                 commit_issue_kill_ex1,

  // Unit faults of EX1
  input  fault_t                               lsu_pipe_fault,
  input  fault_t                               dma_pipe_fault,
  input  fault_t                               ccu_pipe_fault,

  // Run control
  output fault_rec_t                           issue_run_fault_ex1,
  output logic                                 issue_run_commit_ex1,
  output logic                                 issue_run_halt_ex1,
  output logic                                 issue_run_step_ex1,

  // Scoreboard
  output logic [NUM_SREGS-1:0]                 issue_sb_kill_sreg_ex1,
  output logic [NUM_VREGS-1:0]                 issue_sb_kill_vreg_ex1,
  output logic [NUM_MREGS-1:0]                 issue_sb_kill_mreg_ex1,
  output logic [DMA_TAGS-1:0]                  issue_sb_kill_tag_ex1,

  // Slot-0 ALU
  output logic                                 issue_scalar_wr_ex1,
  output logic                                 issue_scalar_commit_ex1,
  output logic [SREG_IDX_W-1:0]                issue_scalar_rd_ex1,
  output res_e                                 issue_scalar_res_ex1,
  output alu_fn_e                              issue_scalar_fn_ex1,
  output logic [XLEN-1:0]                      issue_scalar_opa_ex1,
  output logic [XLEN-1:0]                      issue_scalar_opb_ex1,

  // Lane and loop control
  output logic                                 issue_lane_pend_ex1,
  output logic                                 issue_lane_commit_ex1,
  output logic [NUM_LANES-1:0]                 issue_lane_exec_ex1,
  output logic                                 issue_lane_apply_ex1,
  output div_op_e                              issue_lane_op_ex1,
  output div_entry_t                           issue_lane_entry_ex1,
  output logic                                 issue_lane_fault_ex1,
  output logic                                 issue_loop_valid_ex1,
  output logic                                 issue_loop_commit_ex1,
  output loop_state_t                          issue_loop_after_ex1,

  // Commit to the units, doorbells and trace
  output sreg_wr_t                             issue_all_dmwait_wr_ex1,
  output logic                                 pipe_all_commit,
  output db_update_t                           pipe_host_db_set,
  output db_update_t                           pipe_host_db_clr,
  output commit_t                              pipe_trace_commit
);

  logic                   ex1_valid_q;
  ex1_t                   ex1_q;
  fault_t [NUM_SLOTS-1:0] slot_fault_ex1;
  logic                   fault_ex1;
  logic                   id_fault_ex1;
  logic                   commit_ex1;
  logic                   kill_ex1;

  // EX1 holds a bundle for exactly one cycle; the record follows ID so that only the valid bit
  // waits for the issue decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex1_valid_q <= 1'b0;
    end else begin
      ex1_valid_q <= issue_commit_valid_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex1_q <= '0;
    end else if (issue_commit_load_id) begin
      ex1_q <= issue_commit_record_id;
    end
  end

  // Merge unit faults behind the ID faults of their slot
  always_comb begin
    slot_fault_ex1 = ex1_q.slot_fault;
    if (!slot_fault_ex1[1].valid && ex1_q.has_s1 && lsu_pipe_fault.valid) begin
      slot_fault_ex1[1] = lsu_pipe_fault;
    end
    if (!slot_fault_ex1[1].valid && ex1_q.has_dma && dma_pipe_fault.valid) begin
      slot_fault_ex1[1] = dma_pipe_fault;
    end
    if (!slot_fault_ex1[3].valid && ex1_q.has_s3 && ccu_pipe_fault.valid) begin
      slot_fault_ex1[3] = ccu_pipe_fault;
    end
  end

  // Record the lowest faulting slot
  always_comb begin
    issue_run_fault_ex1 = '0;
    issue_run_fault_ex1.pc = ex1_q.pc;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_fault_ex1[slot].valid) begin
        issue_run_fault_ex1.cause = slot_fault_ex1[slot].cause;
        issue_run_fault_ex1.slot = 2'(slot);
      end
    end
    issue_run_fault_ex1.valid = ex1_valid_q && !ex1_q.killed
        && (slot_fault_ex1[0].valid || slot_fault_ex1[1].valid || slot_fault_ex1[2].valid
            || slot_fault_ex1[3].valid);
  end

  assign fault_ex1 = issue_run_fault_ex1.valid;
  assign id_fault_ex1 = ex1_q.slot_fault[0].valid || ex1_q.slot_fault[1].valid || ex1_q.slot_fault[2].valid
      || ex1_q.slot_fault[3].valid;
  assign commit_ex1 = ex1_valid_q && !ex1_q.killed && !fault_ex1;
  assign kill_ex1 = ex1_valid_q && !commit_ex1;
  assign pipe_all_commit = commit_ex1;

  assign issue_sb_kill_sreg_ex1 = kill_ex1 ? ex1_q.sb_sreg : '0;
  assign issue_sb_kill_vreg_ex1 = kill_ex1 ? ex1_q.sb_vreg : '0;
  assign issue_sb_kill_mreg_ex1 = kill_ex1 ? ex1_q.sb_mreg : '0;
  assign issue_sb_kill_tag_ex1 = kill_ex1 ? ex1_q.sb_tag : '0;

  // Write the status of dmwait at commit
  assign issue_all_dmwait_wr_ex1.valid = commit_ex1 && ex1_q.dmwait_wr;
  assign issue_all_dmwait_wr_ex1.idx = ex1_q.dmwait_rd;
  assign issue_all_dmwait_wr_ex1.data = XLEN'(ex1_q.dmwait_status);

  // Slot 0 in EX1
  assign issue_scalar_wr_ex1 = ex1_valid_q && ex1_q.s0_wr;
  assign issue_scalar_commit_ex1 = commit_ex1;
  assign issue_scalar_rd_ex1 = ex1_q.s0_rd;
  assign issue_scalar_res_ex1 = ex1_q.s0_res;
  assign issue_scalar_fn_ex1 = ex1_q.s0_fn;
  assign issue_scalar_opa_ex1 = ex1_q.s0_opa;
  assign issue_scalar_opb_ex1 = ex1_q.s0_opb;

  assign issue_lane_pend_ex1 = ex1_valid_q && ex1_q.exec_wr;
  assign issue_lane_commit_ex1 = commit_ex1 && ex1_q.exec_wr;
  assign issue_lane_exec_ex1 = ex1_q.exec_value;

  // Stack update in EX1, free of the late unit faults
  assign issue_lane_apply_ex1 = ex1_valid_q && !ex1_q.killed && !id_fault_ex1;
  assign issue_lane_op_ex1 = ex1_q.div_op;
  assign issue_lane_entry_ex1 = ex1_q.div_entry;
  assign issue_lane_fault_ex1 = fault_ex1;

  assign issue_loop_valid_ex1 = ex1_valid_q && !ex1_q.killed;
  assign issue_loop_commit_ex1 = commit_ex1;
  assign issue_loop_after_ex1 = ex1_q.loop_after;

  // Doorbells at commit
  assign pipe_host_db_set.valid = commit_ex1 && ex1_q.db_set;
  assign pipe_host_db_set.bits = ex1_q.s0_opa;
  assign pipe_host_db_clr.valid = commit_ex1 && ex1_q.db_clr;
  assign pipe_host_db_clr.bits = ex1_q.s0_opa;

  // Trace and run control
  assign pipe_trace_commit.valid = commit_ex1 && !ex1_q.reconv;
  assign pipe_trace_commit.pc = ex1_q.pc;
  assign pipe_trace_commit.next_pc = ex1_q.next_pc;
  assign pipe_trace_commit.seq = ex1_q.seq;
  assign pipe_trace_commit.halt = ex1_q.halt;

  // Run control in EX1
  assign issue_run_commit_ex1 = commit_ex1;
  assign issue_run_halt_ex1 = ex1_q.halt;
  assign issue_run_step_ex1 = ex1_valid_q && !ex1_q.killed && ex1_q.step;

  assign commit_issue_valid_ex1 = ex1_valid_q;
  assign commit_issue_record_ex1 = ex1_q;
  assign commit_issue_fault_ex1 = fault_ex1;
  assign commit_issue_commit_ex1 = commit_ex1;
  assign commit_issue_kill_ex1 = kill_ex1;

endmodule

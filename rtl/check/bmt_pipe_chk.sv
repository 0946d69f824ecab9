// Pipeline checker

module bmt_pipe_chk
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic                  running,
  input  logic                  issue_id,
  input  logic                  reconv_id,
  // Only the register fields of the decode are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input  id_dec_t               dec_id,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [NUM_SREGS-1:0]  bypass_id,
  input  logic [NUM_SREGS-1:0]  set_sreg_id,
  input  logic [NUM_VREGS-1:0]  set_vreg_id,
  input  logic [NUM_MREGS-1:0]  set_mreg_id,
  input  logic [NUM_SREGS-1:0]  clr_sreg,
  input  logic [NUM_VREGS-1:0]  clr_vreg,
  input  logic [NUM_MREGS-1:0]  clr_mreg,
  input  logic [NUM_SREGS-1:0]  pending_sreg,
  input  logic [NUM_VREGS-1:0]  pending_vreg,
  input  logic [NUM_MREGS-1:0]  pending_mreg,

  input  logic                  ex1_valid,
  input  logic [NUM_SREGS-1:0]  ex1_sreg,
  input  logic                  commit_ex1,
  input  logic                  kill_ex1,
  input  logic                  lsu_fault_valid,
  input  logic                  ccu_fault_valid,

  input  logic [1:0]            loop_issue_depth,
  input  logic [1:0]            loop_arch_depth,
  input  logic [1:0]            loop_fetch_depth,

  input  logic                  lsu_uop_valid,
  input  logic                  valu_uop_valid,
  input  logic                  ccu_uop_valid,
  input  logic                  lsu_ready,
  input  logic                  ccu_ready,
  input  op3_e                  ccu_uop_op,
  input  logic [VREG_IDX_W-1:0] ccu_uop_dst,
  input  logic                  ccu_vwr_due,
  // Only valid and index of the CRC unit's vector write are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input  vreg_wr_t              ccu_vwr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [NUM_VREGS-1:0]  kill_vreg,

  input  logic                  dbg_valid,
  input  logic                  dbg_done,
  input  logic                  imem_valid,
  input  logic                  imem_write,
  input  logic                  imem_ready,
  input  logic                  imem_rvalid
);

  logic                 hazard_id;
  logic [NUM_VREGS-1:0] guard_set;
  logic [NUM_VREGS-1:0] ccu_write_vreg;
  logic [NUM_VREGS-1:0] guard_vreg_q;
  logic [NUM_VREGS-1:0] guard_written_q;

  // Recompute the hazard from the decoded bundle
  always_comb begin
    hazard_id = 1'b0;
    for (int port = 0; port < NUM_SRD; port++) begin
      if (dec_id.srd_used[port] && pending_sreg[dec_id.srd_idx[port]]
          && !(dec_id.srd_bypass[port] && bypass_id[dec_id.srd_idx[port]])) begin
        hazard_id = 1'b1;
      end
    end
    for (int port = 0; port < NUM_SWR; port++) begin
      if (dec_id.swr_used[port] && dec_id.swr_idx[port] != '0 && pending_sreg[dec_id.swr_idx[port]]
          && !bypass_id[dec_id.swr_idx[port]]) begin
        hazard_id = 1'b1;
      end
    end
    for (int port = 0; port < NUM_VRD; port++) begin
      if (dec_id.vrd_used[port] && pending_vreg[dec_id.vrd_idx[port]]) begin
        hazard_id = 1'b1;
      end
    end
    for (int port = 0; port < 3; port++) begin
      if (dec_id.vwr_used[port] && pending_vreg[dec_id.vwr_idx[port]]) begin
        hazard_id = 1'b1;
      end
    end
    for (int port = 0; port < NUM_MRD; port++) begin
      if (dec_id.mrd_used[port] && pending_mreg[dec_id.mrd_idx[port]]) begin
        hazard_id = 1'b1;
      end
    end
    if (dec_id.mwr_used && pending_mreg[dec_id.mwr_idx]) begin
      hazard_id = 1'b1;
    end
  end

  // Scoreboard
  a_set_clear_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_id |-> ((set_sreg_id & pending_sreg & ~clr_sreg) == '0)
                   && ((set_vreg_id & pending_vreg & ~clr_vreg) == '0)
                   && ((set_mreg_id & pending_mreg & ~clr_mreg) == '0));

  a_no_issue_pending :
  assert property (@(posedge clk) disable iff (!rst_n) issue_id |-> !hazard_id);

  a_r0_m0_never_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_sreg[0] && !pending_mreg[0]);

  a_kill_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ex1 && !issue_id |=> (pending_sreg & $past(
      ex1_sreg
  )) == '0);

  // EX1 and commit
  a_ex1_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ex1_valid |-> $past(issue_id || reconv_id));

  a_reconv_not_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_id && reconv_id));

  a_commit_or_kill :
  assert property (@(posedge clk) disable iff (!rst_n) ex1_valid |-> (commit_ex1 != kill_ex1));

  a_nothing_without_ex1 :
  assert property (@(posedge clk) disable iff (!rst_n) !ex1_valid |-> !commit_ex1 && !kill_ex1);

  a_no_commit_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ex1 |-> !lsu_fault_valid && !ccu_fault_valid);

  // Issue
  a_no_issue_halted :
  assert property (@(posedge clk) disable iff (!rst_n) issue_id |-> running);

  a_uop_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lsu_uop_valid || valu_uop_valid || ccu_uop_valid) |-> issue_id);

  a_lsu_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_uop_valid |-> lsu_ready);

  a_ccu_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ccu_uop_valid |-> ccu_ready);

  // Vector write port of the CRC unit
  a_vcupd_not_on_guard_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ccu_uop_valid && (ccu_uop_op == OP3_VCUPD) |-> !ccu_vwr_due);

  a_guard_write_after_notice :
  assert property (@(posedge clk) disable iff (!rst_n) ccu_vwr_due |-> ##2 ccu_vwr.valid);

  a_ccu_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ccu_vwr.valid |-> pending_vreg[ccu_vwr.idx]);

  // Track guard destinations from issue to their write or kill
  always_comb begin
    guard_set = '0;
    ccu_write_vreg = '0;
    if (ccu_uop_valid && (ccu_uop_op == OP3_VGUARD)) begin
      guard_set[ccu_uop_dst] = 1'b1;
    end
    if (ccu_vwr.valid) begin
      ccu_write_vreg[ccu_vwr.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_vreg_q <= '0;
      guard_written_q <= '0;
    end else begin
      guard_vreg_q <= (guard_vreg_q & ~(kill_vreg | ccu_write_vreg)) | guard_set;
      guard_written_q <= guard_vreg_q & ccu_write_vreg;
    end
  end

  // The bit is set in the cycle after issue and nothing but the unit's write or a kill clears it
  a_guard_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (guard_vreg_q & ~pending_vreg) == '0);

  a_guard_write_clears :
  assert property (@(posedge clk) disable iff (!rst_n) (guard_written_q & pending_vreg) == '0);

  // Loops
  a_loop_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_issue_depth <= 2'd2 && loop_arch_depth <= 2'd2 && loop_fetch_depth <= 2'd2);

  // Host accesses
  a_debug_halted :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_done |-> !running && dbg_valid);

  a_debug_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_done |=> !dbg_done);

  a_imem_halted :
  assert property (@(posedge clk) disable iff (!rst_n) imem_ready |-> !running && imem_valid);

  a_imem_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) imem_rvalid |-> $past(
      imem_ready && !imem_write
  ));

endmodule

bind bmt_pipe bmt_pipe_chk u_pipe_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .running          (run_all_running_q),
  .issue_id         (issue_sb_issue_id),
  .reconv_id        (issue_run_act_id),
  .dec_id           (issue_sb_dec_id),
  .bypass_id        (issue_sb_bypass_id),
  .set_sreg_id      (sb_issue_set_sreg_id),
  .set_vreg_id      (sb_issue_set_vreg_id),
  .set_mreg_id      (sb_issue_set_mreg_id),
  .clr_sreg         (u_scoreboard.clr_sreg),
  .clr_vreg         (u_scoreboard.clr_vreg),
  .clr_mreg         (u_scoreboard.clr_mreg),
  .pending_sreg     (sb_all_sreg_q),
  .pending_vreg     (sb_all_vreg_q),
  .pending_mreg     (sb_all_mreg_q),
  .ex1_valid        (u_issue.ex1_valid_q),
  .ex1_sreg         (u_issue.ex1_q.sb_sreg),
  .commit_ex1       (issue_loop_commit_ex1),
  .kill_ex1         (u_issue.kill_ex1),
  .lsu_fault_valid  (lsu_pipe_fault.valid && u_issue.ex1_q.has_s1),
  .ccu_fault_valid  (ccu_pipe_fault.valid && u_issue.ex1_q.has_s3),
  .loop_issue_depth (u_loop_ctrl.issue_state.depth),
  .loop_arch_depth  (loop_all_arch.depth),
  .loop_fetch_depth (u_fetch.spec_q.depth),
  .lsu_uop_valid    (pipe_lsu_uop.valid),
  .valu_uop_valid   (pipe_valu_uop.valid),
  .ccu_uop_valid    (pipe_ccu_uop.valid),
  .lsu_ready        (lsu_pipe_ready),
  .ccu_ready        (ccu_pipe_ready),
  .ccu_uop_op       (pipe_ccu_uop.op),
  .ccu_uop_dst      (pipe_ccu_uop.dst),
  .ccu_vwr_due      (ccu_pipe_vwr_due),
  .ccu_vwr          (ccu_vrf_wr),
  .kill_vreg        (issue_sb_kill_vreg_ex1),
  .dbg_valid        (host_pipe_dbg.valid),
  .dbg_done         (pipe_host_dbg.done),
  .imem_valid       (host_pipe_imem_req.valid),
  .imem_write       (host_pipe_imem_req.write),
  .imem_ready       (pipe_host_imem_ready),
  .imem_rvalid      (pipe_host_imem_rvalid)
);

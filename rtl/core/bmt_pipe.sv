// Core pipeline: fetch, issue, scalar slot and lane control

module bmt_pipe
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,

  // Run control
  input  logic                         host_pipe_start,
  input  logic                         host_pipe_step,
  input  logic                         host_pipe_stop,
  input  logic                         host_pipe_pc_load,
  input  logic [PC_W-1:0]              host_pipe_pc,
  input  logic [1:0]                   host_pipe_bp_en,
  input  logic [1:0][PC_W-1:0]         host_pipe_bp_pc,
  output logic                         pipe_host_running,
  output logic [PC_W-1:0]              pipe_host_pc,
  output run_event_t                   pipe_host_event,
  output fault_rec_t                   pipe_host_fault,

  // Debug access
  input  dbg_req_t                     host_pipe_dbg,
  output dbg_rsp_t                     pipe_host_dbg,

  // Instruction memory access while halted
  input  imem_req_t                    host_pipe_imem_req,
  output logic                         pipe_host_imem_ready,
  output logic                         pipe_host_imem_rvalid,
  output logic [63:0]                  pipe_host_imem_rdata,

  // Doorbells
  output db_update_t                   pipe_host_db_set,
  output db_update_t                   pipe_host_db_clr,
  input  logic [XLEN-1:0]              host_pipe_db_h2c,

  // Vector and mask register reads in ID
  output logic [5:0][VREG_IDX_W-1:0]   pipe_vrf_rd_idx,
  output logic [5:0][MREG_IDX_W-1:0]   pipe_vrf_mrd_idx,
  input  logic [5:0][VBYTES-1:0]       vrf_pipe_mrd_data,
  output dbg_req_t                     pipe_vrf_dbg,
  input  logic [63:0]                  vrf_pipe_dbg_rdata,

  // Register writes, seen for the scoreboard
  input  vreg_wr_t                     lsu_vrf_wr,
  input  vreg_wr_t                     valu_vrf_wr,
  input  vreg_wr_t                     ccu_vrf_wr,
  input  mreg_wr_t                     valu_vrf_mwr,
  input  sreg_wr_t                     lsu_pipe_sreg_wr,
  input  sreg_wr_t                     valu_pipe_sreg_wr,
  input  sreg_wr_t [1:0]               ccu_pipe_sreg_wr,

  // Slot micro-ops, valid in the cycle they issue
  output lsu_uop_t                     pipe_lsu_uop,
  output valu_uop_t                    pipe_valu_uop,
  output ccu_uop_t                     pipe_ccu_uop,
  output dma_uop_t                     pipe_dma_uop,
  output logic                         pipe_all_commit,
  input  logic                         lsu_pipe_ready,
  input  logic                         ccu_pipe_ready,
  input  logic                         dma_pipe_ready,
  input  fault_t                       dma_pipe_fault,
  input  dma_done_t                    dma_pipe_done,
  output logic [SEQ_W-1:0]             pipe_guard_seq,
  input  logic                         guard_pipe_hold,
  input  logic [NUM_CRC_CTX-1:0]       ccu_pipe_ctx_inuse,
  input  logic [NUM_CRC_CTX-1:0]       ccu_pipe_ctx_wide,
  input  logic                         ccu_pipe_vwr_due,
  input  fault_t                       lsu_pipe_fault,
  input  fault_t                       ccu_pipe_fault,
  input  logic                         lsu_pipe_store_pending,

  // Trace
  output commit_t                      pipe_trace_commit,
  output sreg_wr_t                     pipe_trace_sreg_wr,
  output sreg_wr_t                     pipe_trace_dmwait_wr,

  output logic                         pipe_busy
);

  // Issue stage
  logic                                fetch_issue_valid_if;
  logic [PC_W-1:0]                     fetch_issue_pc_if;
  logic [PC_W-1:0]                     fetch_issue_next_if;
  logic [PC_W-1:0]                     fetch_issue_target_if;
  logic [PC_W-1:0]                     fetch_issue_skip_if;
  logic [PC_W-1:0]                     fetch_issue_join_if;
  logic                                fetch_issue_switch_if;
  logic                                issue_fetch_stack_busy_id;
  logic [PC_W-1:0]                     lane_fetch_join_q;
  logic                                lane_fetch_second_q;
  logic [PC_W-1:0]                     lane_fetch_second_pc_q;
  logic                                lane_issue_chain_id;
  div_entry_t                          lane_issue_next_id;
  div_entry_t                          issue_lane_push_entry_id;
  logic                                issue_lane_switch_id;
  bundle_t                             fetch_issue_bundle_if;
  logic                                issue_fetch_take_id;
  logic                                issue_fetch_redirect_id;
  logic [PC_W-1:0]                     issue_fetch_target_id;
  logic                                issue_all_busy;

  // Run control
  logic                                run_all_running_q;
  logic                                run_fetch_restart;
  logic [PC_W-1:0]                     run_fetch_pc_q;
  logic                                run_issue_bp_id;
  logic                                run_issue_step_q;
  logic                                issue_run_valid_id;
  logic [PC_W-1:0]                     issue_run_pc_id;
  logic                                issue_run_issue_id;
  logic                                issue_run_act_id;
  logic                                issue_run_halt_id;
  logic [PC_W-1:0]                     issue_run_next_pc_id;
  fault_rec_t                          issue_run_fault_ex1;
  logic                                issue_run_commit_ex1;
  logic                                issue_run_halt_ex1;
  logic                                issue_run_step_ex1;

  // Scoreboard
  id_dec_t                             issue_sb_dec_id;
  logic                                issue_sb_issue_id;
  logic [NUM_SREGS-1:0]                issue_sb_bypass_id;
  logic                                sb_issue_hazard_id;
  logic [NUM_SREGS-1:0]                sb_issue_set_sreg_id;
  logic [NUM_VREGS-1:0]                sb_issue_set_vreg_id;
  logic [NUM_MREGS-1:0]                sb_issue_set_mreg_id;
  logic [NUM_SREGS-1:0]                issue_sb_kill_sreg_ex1;
  logic [NUM_VREGS-1:0]                issue_sb_kill_vreg_ex1;
  logic [NUM_MREGS-1:0]                issue_sb_kill_mreg_ex1;
  logic [DMA_TAGS-1:0]                 issue_sb_kill_tag_ex1;
  logic [DMA_STATUS_W-1:0]             sb_issue_tag_status_id;
  logic [DMA_TAGS-1:0]                 sb_all_tag_q;
  sreg_wr_t                            issue_all_dmwait_wr_ex1;
  logic [NUM_SREGS-1:0]                sb_all_sreg_q;
  logic [NUM_VREGS-1:0]                sb_all_vreg_q;
  logic [NUM_MREGS-1:0]                sb_all_mreg_q;

  // Scalar registers
  logic [NUM_SRD-1:0][SREG_IDX_W-1:0]  issue_scalar_rd_idx_id;
  logic [NUM_SREGS-1:0]                issue_scalar_rs_sel_id;
  logic [NUM_SREGS-1:0]                issue_scalar_rt_sel_id;
  logic [XLEN-1:0]                     scalar_issue_rs_id;
  logic [XLEN-1:0]                     scalar_issue_rt_id;
  logic [NUM_SRD-1:0][XLEN-1:0]        scalar_issue_rd_data_id;
  logic                                issue_scalar_wr_ex1;
  logic                                issue_scalar_commit_ex1;
  logic [SREG_IDX_W-1:0]               issue_scalar_rd_ex1;
  res_e                                issue_scalar_res_ex1;
  alu_fn_e                             issue_scalar_fn_ex1;
  logic [XLEN-1:0]                     issue_scalar_opa_ex1;
  logic [XLEN-1:0]                     issue_scalar_opb_ex1;
  sreg_wr_t                            scalar_all_wr_ex1;

  // Lane control
  logic [NUM_LANES-1:0]                lane_issue_exec_id;
  logic [NUM_LANES-1:0]                lane_issue_mask_lanes_id;
  logic [NUM_LANES-1:0]                lane_issue_any_lanes_id;
  logic [NUM_LANES-1:0]                lane_issue_all_lanes_id;
  logic                                lane_issue_any_id;
  logic                                lane_issue_all_id;
  logic                                lane_issue_reconv_id;
  div_entry_t                          lane_issue_top_id;
  logic [DIV_DEPTH_W-1:0]              lane_issue_depth_id;
  logic                                lane_issue_join_top_id;
  logic                                issue_lane_load_id;
  logic [PC_W-1:0]                     issue_lane_pc_id;
  logic [PC_W-1:0]                     issue_lane_join_id;
  logic                                issue_lane_push_id;
  logic                                issue_lane_pop_id;
  logic                                issue_lane_apply_ex1;
  div_op_e                             issue_lane_op_ex1;
  div_entry_t                          issue_lane_entry_ex1;
  logic                                issue_lane_fault_ex1;
  logic [63:0]                         lane_debug_stack_rdata;
  logic                                lane_debug_busy;
  logic                                issue_lane_pend_ex1;
  logic                                issue_lane_commit_ex1;
  logic [NUM_LANES-1:0]                issue_lane_exec_ex1;
  logic [NUM_LANES-1:0]                lane_all_exec_q;

  // Loop control
  logic [PC_W-1:0]                     issue_loop_pc_id;
  logic [PC_W-1:0]                     issue_loop_next_id;
  logic [PC_W-1:0]                     issue_loop_last_id;
  ctl_e                                issue_loop_ctl_id;
  logic [LOOP_CNT_W-1:0]               issue_loop_count_id;
  logic                                issue_loop_redirect_id;
  logic                                issue_loop_hold_id;
  logic                                loop_issue_at_end_id;
  logic                                loop_issue_fault_id;
  logic                                loop_issue_skip_id;
  logic [PC_W-1:0]                     loop_issue_seq_pc_id;
  loop_state_t                         loop_issue_after_id;
  logic                                issue_loop_valid_ex1;
  logic                                issue_loop_commit_ex1;
  loop_state_t                         issue_loop_after_ex1;
  logic                                loop_fetch_restore;
  loop_state_t                         loop_fetch_state;
  loop_state_t                         loop_all_arch;

  // Debug access
  logic [SREG_IDX_W-1:0]               debug_scalar_idx;
  logic [XLEN-1:0]                     scalar_debug_rdata;
  sreg_wr_t                            debug_scalar_wr;
  logic                                debug_lane_wr;
  logic                                debug_lane_stack_wr;
  logic                                debug_run_pc_wr;

  bmt_fetch u_fetch (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .run_fetch_running       (run_all_running_q),
    .run_fetch_restart       (run_fetch_restart),
    .run_fetch_pc            (run_fetch_pc_q),
    .issue_fetch_take_id     (issue_fetch_take_id),
    .issue_fetch_redirect_id (issue_fetch_redirect_id),
    .issue_fetch_target_id   (issue_fetch_target_id),
    .fetch_issue_valid_if    (fetch_issue_valid_if),
    .fetch_issue_pc_if       (fetch_issue_pc_if),
    .fetch_issue_next_if     (fetch_issue_next_if),
    .fetch_issue_target_if   (fetch_issue_target_if),
    .fetch_issue_skip_if     (fetch_issue_skip_if),
    .fetch_issue_join_if     (fetch_issue_join_if),
    .fetch_issue_bundle_if   (fetch_issue_bundle_if),
    .issue_fetch_stack_busy_id (issue_fetch_stack_busy_id),
    .lane_fetch_join_q       (lane_fetch_join_q),
    .lane_fetch_second_q     (lane_fetch_second_q),
    .lane_fetch_second_pc_q  (lane_fetch_second_pc_q),
    .fetch_issue_switch_if   (fetch_issue_switch_if),
    .loop_fetch_restore      (loop_fetch_restore),
    .loop_fetch_state        (loop_fetch_state),
    .host_pipe_imem_req      (host_pipe_imem_req),
    .pipe_host_imem_ready    (pipe_host_imem_ready),
    .pipe_host_imem_rvalid   (pipe_host_imem_rvalid),
    .pipe_host_imem_rdata    (pipe_host_imem_rdata)
  );

  bmt_issue u_issue (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .fetch_issue_valid_if     (fetch_issue_valid_if),
    .fetch_issue_pc_if        (fetch_issue_pc_if),
    .fetch_issue_next_if      (fetch_issue_next_if),
    .fetch_issue_target_if    (fetch_issue_target_if),
    .fetch_issue_skip_if      (fetch_issue_skip_if),
    .fetch_issue_join_if      (fetch_issue_join_if),
    .fetch_issue_switch_if    (fetch_issue_switch_if),
    .issue_fetch_stack_busy_id (issue_fetch_stack_busy_id),
    .fetch_issue_bundle_if    (fetch_issue_bundle_if),
    .issue_fetch_take_id      (issue_fetch_take_id),
    .issue_fetch_redirect_id  (issue_fetch_redirect_id),
    .issue_fetch_target_id    (issue_fetch_target_id),
    .run_issue_running        (run_all_running_q),
    .run_issue_bp_id          (run_issue_bp_id),
    .run_issue_step_q         (run_issue_step_q),
    .issue_run_valid_id       (issue_run_valid_id),
    .issue_run_pc_id          (issue_run_pc_id),
    .issue_run_issue_id       (issue_run_issue_id),
    .issue_run_act_id         (issue_run_act_id),
    .issue_run_halt_id        (issue_run_halt_id),
    .issue_run_next_pc_id     (issue_run_next_pc_id),
    .issue_run_fault_ex1      (issue_run_fault_ex1),
    .issue_run_commit_ex1     (issue_run_commit_ex1),
    .issue_run_halt_ex1       (issue_run_halt_ex1),
    .issue_run_step_ex1       (issue_run_step_ex1),
    .issue_sb_dec_id          (issue_sb_dec_id),
    .issue_sb_issue_id        (issue_sb_issue_id),
    .issue_sb_bypass_id       (issue_sb_bypass_id),
    .sb_issue_hazard_id       (sb_issue_hazard_id),
    .sb_issue_set_sreg_id     (sb_issue_set_sreg_id),
    .sb_issue_set_vreg_id     (sb_issue_set_vreg_id),
    .sb_issue_set_mreg_id     (sb_issue_set_mreg_id),
    .issue_sb_kill_sreg_ex1   (issue_sb_kill_sreg_ex1),
    .issue_sb_kill_vreg_ex1   (issue_sb_kill_vreg_ex1),
    .issue_sb_kill_mreg_ex1   (issue_sb_kill_mreg_ex1),
    .issue_sb_kill_tag_ex1    (issue_sb_kill_tag_ex1),
    .sb_issue_tag_status_id   (sb_issue_tag_status_id),
    .issue_scalar_rd_idx_id   (issue_scalar_rd_idx_id),
    .issue_scalar_rs_sel_id   (issue_scalar_rs_sel_id),
    .issue_scalar_rt_sel_id   (issue_scalar_rt_sel_id),
    .scalar_issue_rs_id       (scalar_issue_rs_id),
    .scalar_issue_rt_id       (scalar_issue_rt_id),
    .scalar_issue_rd_data_id  (scalar_issue_rd_data_id),
    .issue_scalar_wr_ex1      (issue_scalar_wr_ex1),
    .issue_scalar_commit_ex1  (issue_scalar_commit_ex1),
    .issue_scalar_rd_ex1      (issue_scalar_rd_ex1),
    .issue_scalar_res_ex1     (issue_scalar_res_ex1),
    .issue_scalar_fn_ex1      (issue_scalar_fn_ex1),
    .issue_scalar_opa_ex1     (issue_scalar_opa_ex1),
    .issue_scalar_opb_ex1     (issue_scalar_opb_ex1),
    .lane_issue_exec_id       (lane_issue_exec_id),
    .lane_issue_mask_lanes_id (lane_issue_mask_lanes_id),
    .lane_issue_any_lanes_id  (lane_issue_any_lanes_id),
    .lane_issue_all_lanes_id  (lane_issue_all_lanes_id),
    .lane_issue_any_id        (lane_issue_any_id),
    .lane_issue_all_id        (lane_issue_all_id),
    .issue_lane_pend_ex1      (issue_lane_pend_ex1),
    .issue_lane_commit_ex1    (issue_lane_commit_ex1),
    .issue_lane_exec_ex1      (issue_lane_exec_ex1),
    .lane_issue_reconv_id     (lane_issue_reconv_id),
    .lane_issue_chain_id      (lane_issue_chain_id),
    .lane_issue_top_id        (lane_issue_top_id),
    .lane_issue_next_id       (lane_issue_next_id),
    .lane_issue_depth_id      (lane_issue_depth_id),
    .lane_issue_join_top_id   (lane_issue_join_top_id),
    .issue_lane_load_id       (issue_lane_load_id),
    .issue_lane_pc_id         (issue_lane_pc_id),
    .issue_lane_join_id       (issue_lane_join_id),
    .issue_lane_push_id       (issue_lane_push_id),
    .issue_lane_push_entry_id (issue_lane_push_entry_id),
    .issue_lane_pop_id        (issue_lane_pop_id),
    .issue_lane_switch_id     (issue_lane_switch_id),
    .issue_lane_apply_ex1     (issue_lane_apply_ex1),
    .issue_lane_op_ex1        (issue_lane_op_ex1),
    .issue_lane_entry_ex1     (issue_lane_entry_ex1),
    .issue_lane_fault_ex1     (issue_lane_fault_ex1),
    .issue_loop_pc_id         (issue_loop_pc_id),
    .issue_loop_next_id       (issue_loop_next_id),
    .issue_loop_last_id       (issue_loop_last_id),
    .issue_loop_ctl_id        (issue_loop_ctl_id),
    .issue_loop_count_id      (issue_loop_count_id),
    .issue_loop_redirect_id   (issue_loop_redirect_id),
    .issue_loop_hold_id       (issue_loop_hold_id),
    .loop_issue_at_end_id     (loop_issue_at_end_id),
    .loop_issue_fault_id      (loop_issue_fault_id),
    .loop_issue_skip_id       (loop_issue_skip_id),
    .loop_issue_seq_pc_id     (loop_issue_seq_pc_id),
    .loop_issue_after_id      (loop_issue_after_id),
    .issue_loop_valid_ex1     (issue_loop_valid_ex1),
    .issue_loop_commit_ex1    (issue_loop_commit_ex1),
    .issue_loop_after_ex1     (issue_loop_after_ex1),
    .pipe_vrf_rd_idx          (pipe_vrf_rd_idx),
    .pipe_vrf_mrd_idx         (pipe_vrf_mrd_idx),
    .vrf_pipe_mrd_data        (vrf_pipe_mrd_data),
    .pipe_lsu_uop             (pipe_lsu_uop),
    .pipe_valu_uop            (pipe_valu_uop),
    .pipe_ccu_uop             (pipe_ccu_uop),
    .pipe_dma_uop             (pipe_dma_uop),
    .issue_all_dmwait_wr_ex1  (issue_all_dmwait_wr_ex1),
    .pipe_all_commit          (pipe_all_commit),
    .lsu_pipe_ready           (lsu_pipe_ready),
    .ccu_pipe_ready           (ccu_pipe_ready),
    .dma_pipe_ready           (dma_pipe_ready),
    .dma_pipe_fault           (dma_pipe_fault),
    .issue_guard_seq          (pipe_guard_seq),
    .guard_issue_hold         (guard_pipe_hold),
    .ccu_pipe_ctx_inuse       (ccu_pipe_ctx_inuse),
    .ccu_pipe_ctx_wide        (ccu_pipe_ctx_wide),
    .ccu_pipe_vwr_due         (ccu_pipe_vwr_due),
    .lsu_pipe_fault           (lsu_pipe_fault),
    .ccu_pipe_fault           (ccu_pipe_fault),
    .lsu_pipe_store_pending   (lsu_pipe_store_pending),
    .pipe_host_db_set         (pipe_host_db_set),
    .pipe_host_db_clr         (pipe_host_db_clr),
    .pipe_trace_commit        (pipe_trace_commit),
    .issue_all_busy           (issue_all_busy)
  );

  bmt_scoreboard u_scoreboard (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .issue_sb_dec_id        (issue_sb_dec_id),
    .issue_sb_issue_id      (issue_sb_issue_id),
    .issue_sb_bypass_id     (issue_sb_bypass_id),
    .sb_issue_hazard_id     (sb_issue_hazard_id),
    .sb_issue_set_sreg_id   (sb_issue_set_sreg_id),
    .sb_issue_set_vreg_id   (sb_issue_set_vreg_id),
    .sb_issue_set_mreg_id   (sb_issue_set_mreg_id),
    .issue_sb_kill_sreg_ex1 (issue_sb_kill_sreg_ex1),
    .issue_sb_kill_vreg_ex1 (issue_sb_kill_vreg_ex1),
    .issue_sb_kill_mreg_ex1 (issue_sb_kill_mreg_ex1),
    .issue_sb_kill_tag_ex1  (issue_sb_kill_tag_ex1),
    .scalar_sb_wr_ex1       (scalar_all_wr_ex1),
    .lsu_pipe_sreg_wr       (lsu_pipe_sreg_wr),
    .valu_pipe_sreg_wr      (valu_pipe_sreg_wr),
    .ccu_pipe_sreg_wr       (ccu_pipe_sreg_wr),
    .lsu_vrf_wr             (lsu_vrf_wr),
    .valu_vrf_wr            (valu_vrf_wr),
    .ccu_vrf_wr             (ccu_vrf_wr),
    .valu_vrf_mwr           (valu_vrf_mwr),
    .issue_sb_dmwait_wr_ex1 (issue_all_dmwait_wr_ex1),
    .dma_pipe_done          (dma_pipe_done),
    .sb_issue_tag_status_id (sb_issue_tag_status_id),
    .sb_all_sreg_q          (sb_all_sreg_q),
    .sb_all_vreg_q          (sb_all_vreg_q),
    .sb_all_mreg_q          (sb_all_mreg_q),
    .sb_all_tag_q           (sb_all_tag_q)
  );

  bmt_scalar u_scalar (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .issue_scalar_rd_idx_id  (issue_scalar_rd_idx_id),
    .scalar_issue_rd_data_id (scalar_issue_rd_data_id),
    .issue_scalar_rs_sel_id  (issue_scalar_rs_sel_id),
    .issue_scalar_rt_sel_id  (issue_scalar_rt_sel_id),
    .scalar_issue_rs_id      (scalar_issue_rs_id),
    .scalar_issue_rt_id      (scalar_issue_rt_id),
    .issue_scalar_wr_ex1     (issue_scalar_wr_ex1),
    .issue_scalar_commit_ex1 (issue_scalar_commit_ex1),
    .issue_scalar_rd_ex1     (issue_scalar_rd_ex1),
    .issue_scalar_res_ex1    (issue_scalar_res_ex1),
    .issue_scalar_fn_ex1     (issue_scalar_fn_ex1),
    .issue_scalar_opa_ex1    (issue_scalar_opa_ex1),
    .issue_scalar_opb_ex1    (issue_scalar_opb_ex1),
    .host_pipe_db_h2c        (host_pipe_db_h2c),
    .scalar_all_wr_ex1       (scalar_all_wr_ex1),
    .lsu_pipe_sreg_wr        (lsu_pipe_sreg_wr),
    .valu_pipe_sreg_wr       (valu_pipe_sreg_wr),
    .ccu_pipe_sreg_wr        (ccu_pipe_sreg_wr),
    .issue_all_dmwait_wr_ex1 (issue_all_dmwait_wr_ex1),
    .debug_scalar_idx        (debug_scalar_idx),
    .scalar_debug_rdata      (scalar_debug_rdata),
    .debug_scalar_wr         (debug_scalar_wr)
  );

  bmt_lane_ctrl u_lane_ctrl (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .issue_lane_pend_ex1      (issue_lane_pend_ex1),
    .issue_lane_commit_ex1    (issue_lane_commit_ex1),
    .issue_lane_exec_ex1      (issue_lane_exec_ex1),
    .issue_lane_apply_ex1     (issue_lane_apply_ex1),
    .issue_lane_op_ex1        (issue_lane_op_ex1),
    .issue_lane_entry_ex1     (issue_lane_entry_ex1),
    .issue_lane_fault_ex1     (issue_lane_fault_ex1),
    .issue_lane_load_id       (issue_lane_load_id),
    .fetch_lane_pc_if         (fetch_issue_pc_if),
    .issue_lane_pc_id         (issue_lane_pc_id),
    .issue_lane_join_id       (issue_lane_join_id),
    .issue_lane_push_id       (issue_lane_push_id),
    .issue_lane_push_entry_id (issue_lane_push_entry_id),
    .issue_lane_pop_id        (issue_lane_pop_id),
    .issue_lane_switch_id     (issue_lane_switch_id),
    .lane_issue_reconv_id     (lane_issue_reconv_id),
    .lane_issue_chain_id      (lane_issue_chain_id),
    .lane_issue_top_id        (lane_issue_top_id),
    .lane_issue_next_id       (lane_issue_next_id),
    .lane_issue_depth_id      (lane_issue_depth_id),
    .lane_issue_join_top_id   (lane_issue_join_top_id),
    .lane_fetch_join_q        (lane_fetch_join_q),
    .lane_fetch_second_q      (lane_fetch_second_q),
    .lane_fetch_second_pc_q   (lane_fetch_second_pc_q),
    .debug_lane_wr            (debug_lane_wr),
    .debug_lane_exec          (host_pipe_dbg.wdata[NUM_LANES-1:0]),
    .debug_lane_stack_wr      (debug_lane_stack_wr),
    .debug_lane_stack_idx     (host_pipe_dbg.idx),
    .debug_lane_stack_wdata   (host_pipe_dbg.wdata),
    .lane_debug_stack_rdata   (lane_debug_stack_rdata),
    .lane_debug_busy          (lane_debug_busy),
    .vrf_lane_mask_id         (vrf_pipe_mrd_data[MRD_S0]),
    .lane_issue_exec_id       (lane_issue_exec_id),
    .lane_issue_mask_lanes_id (lane_issue_mask_lanes_id),
    .lane_issue_any_lanes_id  (lane_issue_any_lanes_id),
    .lane_issue_all_lanes_id  (lane_issue_all_lanes_id),
    .lane_issue_any_id        (lane_issue_any_id),
    .lane_issue_all_id        (lane_issue_all_id),
    .lane_all_exec_q          (lane_all_exec_q)
  );

  bmt_loop_ctrl u_loop_ctrl (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .issue_loop_pc_id       (issue_loop_pc_id),
    .issue_loop_next_id     (issue_loop_next_id),
    .issue_loop_last_id     (issue_loop_last_id),
    .issue_loop_ctl_id      (issue_loop_ctl_id),
    .issue_loop_count_id    (issue_loop_count_id),
    .issue_loop_redirect_id (issue_loop_redirect_id),
    .issue_loop_hold_id     (issue_loop_hold_id),
    .loop_issue_at_end_id   (loop_issue_at_end_id),
    .loop_issue_fault_id    (loop_issue_fault_id),
    .loop_issue_skip_id     (loop_issue_skip_id),
    .loop_issue_seq_pc_id   (loop_issue_seq_pc_id),
    .loop_issue_after_id    (loop_issue_after_id),
    .issue_loop_valid_ex1   (issue_loop_valid_ex1),
    .issue_loop_commit_ex1  (issue_loop_commit_ex1),
    .issue_loop_after_ex1   (issue_loop_after_ex1),
    .run_loop_running       (run_all_running_q),
    .loop_fetch_restore     (loop_fetch_restore),
    .loop_fetch_state       (loop_fetch_state),
    .loop_all_arch          (loop_all_arch)
  );

  bmt_pipe_run u_pipe_run (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_pipe_start      (host_pipe_start),
    .host_pipe_step       (host_pipe_step),
    .host_pipe_stop       (host_pipe_stop),
    .host_pipe_pc_load    (host_pipe_pc_load),
    .host_pipe_pc         (host_pipe_pc),
    .host_pipe_bp_en      (host_pipe_bp_en),
    .host_pipe_bp_pc      (host_pipe_bp_pc),
    .debug_run_pc_wr      (debug_run_pc_wr),
    .debug_run_pc         (host_pipe_dbg.wdata[PC_W-1:0]),
    .issue_run_valid_id   (issue_run_valid_id),
    .issue_run_pc_id      (issue_run_pc_id),
    .issue_run_issue_id   (issue_run_issue_id),
    .issue_run_act_id     (issue_run_act_id),
    .issue_run_halt_id    (issue_run_halt_id),
    .issue_run_next_pc_id (issue_run_next_pc_id),
    .run_issue_bp_id      (run_issue_bp_id),
    .run_issue_step_q     (run_issue_step_q),
    .issue_run_fault_ex1  (issue_run_fault_ex1),
    .issue_run_commit_ex1 (issue_run_commit_ex1),
    .issue_run_halt_ex1   (issue_run_halt_ex1),
    .issue_run_step_ex1   (issue_run_step_ex1),
    .run_all_running_q    (run_all_running_q),
    .run_fetch_restart    (run_fetch_restart),
    .run_fetch_pc_q       (run_fetch_pc_q),
    .pipe_host_running    (pipe_host_running),
    .pipe_host_pc         (pipe_host_pc),
    .pipe_host_event      (pipe_host_event),
    .pipe_host_fault      (pipe_host_fault)
  );

  bmt_debug u_debug (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_pipe_dbg        (host_pipe_dbg),
    .pipe_host_dbg        (pipe_host_dbg),
    .run_debug_running    (run_all_running_q),
    .issue_debug_busy_ex1 (issue_all_busy || lane_debug_busy),
    .sb_debug_sreg        (sb_all_sreg_q),
    .sb_debug_vreg        (sb_all_vreg_q),
    .sb_debug_mreg        (sb_all_mreg_q),
    .debug_scalar_idx     (debug_scalar_idx),
    .scalar_debug_rdata   (scalar_debug_rdata),
    .lane_debug_exec      (lane_all_exec_q),
    .loop_debug_state     (loop_all_arch),
    .lane_debug_stack_rdata (lane_debug_stack_rdata),
    .run_debug_pc         (run_fetch_pc_q),
    .pipe_vrf_dbg         (pipe_vrf_dbg),
    .vrf_pipe_dbg_rdata   (vrf_pipe_dbg_rdata),
    .debug_scalar_wr      (debug_scalar_wr),
    .debug_lane_wr        (debug_lane_wr),
    .debug_lane_stack_wr  (debug_lane_stack_wr),
    .debug_run_pc_wr      (debug_run_pc_wr)
  );

  // Trace every slot-0 register write
  assign pipe_trace_sreg_wr = scalar_all_wr_ex1;
  assign pipe_trace_dmwait_wr = issue_all_dmwait_wr_ex1;

  assign pipe_busy = issue_all_busy || fetch_issue_valid_if || (|sb_all_sreg_q) || (|sb_all_vreg_q)
      || (|sb_all_mreg_q) || (|sb_all_tag_q);

endmodule

// Issue, branch resolve and commit

module bmt_issue
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Fetch
  input  logic                                 fetch_issue_valid_if,
  input  logic [PC_W-1:0]                      fetch_issue_pc_if,
  input  logic [PC_W-1:0]                      fetch_issue_next_if,
  input  logic [PC_W-1:0]                      fetch_issue_target_if,
  input  logic [PC_W-1:0]                      fetch_issue_skip_if,
  input  logic [PC_W-1:0]                      fetch_issue_join_if,
  input  logic                                 fetch_issue_switch_if,
  input  bundle_t                              fetch_issue_bundle_if,
  output logic                                 issue_fetch_take_id,
  output logic                                 issue_fetch_redirect_id,
  output logic [PC_W-1:0]                      issue_fetch_target_id,
  output logic                                 issue_fetch_stack_busy_id,

  // Run control
  input  logic                                 run_issue_running,
  input  logic                                 run_issue_bp_id,
  input  logic                                 run_issue_step_q,
  output logic                                 issue_run_valid_id,
  output logic [PC_W-1:0]                      issue_run_pc_id,
  output logic                                 issue_run_issue_id,
  output logic                                 issue_run_act_id,
  output logic                                 issue_run_halt_id,
  output logic [PC_W-1:0]                      issue_run_next_pc_id,
  output fault_rec_t                           issue_run_fault_ex1,
  output logic                                 issue_run_commit_ex1,
  output logic                                 issue_run_halt_ex1,
  output logic                                 issue_run_step_ex1,

  // Scoreboard
  output id_dec_t                              issue_sb_dec_id,
  output logic                                 issue_sb_issue_id,
  output logic [NUM_SREGS-1:0]                 issue_sb_bypass_id,
  input  logic                                 sb_issue_hazard_id,
  input  logic [NUM_SREGS-1:0]                 sb_issue_set_sreg_id,
  input  logic [NUM_VREGS-1:0]                 sb_issue_set_vreg_id,
  input  logic [NUM_MREGS-1:0]                 sb_issue_set_mreg_id,
  output logic [NUM_SREGS-1:0]                 issue_sb_kill_sreg_ex1,
  output logic [NUM_VREGS-1:0]                 issue_sb_kill_vreg_ex1,
  output logic [NUM_MREGS-1:0]                 issue_sb_kill_mreg_ex1,
  output logic [DMA_TAGS-1:0]                  issue_sb_kill_tag_ex1,
  input  logic [DMA_STATUS_W-1:0]              sb_issue_tag_status_id,

  // Scalar registers and slot-0 ALU
  output logic [NUM_SRD-1:0][SREG_IDX_W-1:0]   issue_scalar_rd_idx_id,
  input  logic [NUM_SRD-1:0][XLEN-1:0]         scalar_issue_rd_data_id,
  output logic [NUM_SREGS-1:0]                 issue_scalar_rs_sel_id,
  output logic [NUM_SREGS-1:0]                 issue_scalar_rt_sel_id,
  input  logic [XLEN-1:0]                      scalar_issue_rs_id,
  input  logic [XLEN-1:0]                      scalar_issue_rt_id,
  output logic                                 issue_scalar_wr_ex1,
  output logic                                 issue_scalar_commit_ex1,
  output logic [SREG_IDX_W-1:0]                issue_scalar_rd_ex1,
  output res_e                                 issue_scalar_res_ex1,
  output alu_fn_e                              issue_scalar_fn_ex1,
  output logic [XLEN-1:0]                      issue_scalar_opa_ex1,
  output logic [XLEN-1:0]                      issue_scalar_opb_ex1,

  // Lane control
  input  logic [NUM_LANES-1:0]                 lane_issue_exec_id,
  input  logic [NUM_LANES-1:0]                 lane_issue_mask_lanes_id,
  input  logic [NUM_LANES-1:0]                 lane_issue_any_lanes_id,
  input  logic [NUM_LANES-1:0]                 lane_issue_all_lanes_id,
  input  logic                                 lane_issue_any_id,
  input  logic                                 lane_issue_all_id,
  output logic                                 issue_lane_pend_ex1,
  output logic                                 issue_lane_commit_ex1,
  output logic [NUM_LANES-1:0]                 issue_lane_exec_ex1,

  // Divergence stack
  input  logic                                 lane_issue_reconv_id,
  input  logic                                 lane_issue_chain_id,
  // The joins of the entries are compared in lane control, and only the path of the entry
  // below the top is taken
  /* verilator lint_off UNUSEDSIGNAL */
  input  div_entry_t                           lane_issue_top_id,
  input  div_entry_t                           lane_issue_next_id,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [DIV_DEPTH_W-1:0]               lane_issue_depth_id,
  input  logic                                 lane_issue_join_top_id,
  output logic                                 issue_lane_load_id,
  output logic [PC_W-1:0]                      issue_lane_pc_id,
  output logic [PC_W-1:0]                      issue_lane_join_id,
  output logic                                 issue_lane_push_id,
  output div_entry_t                           issue_lane_push_entry_id,
  output logic                                 issue_lane_pop_id,
  output logic                                 issue_lane_switch_id,
  output logic                                 issue_lane_apply_ex1,
  output div_op_e                              issue_lane_op_ex1,
  output div_entry_t                           issue_lane_entry_ex1,
  output logic                                 issue_lane_fault_ex1,

  // Loop control
  output logic [PC_W-1:0]                      issue_loop_pc_id,
  output logic [PC_W-1:0]                      issue_loop_next_id,
  output logic [PC_W-1:0]                      issue_loop_last_id,
  output ctl_e                                 issue_loop_ctl_id,
  output logic [LOOP_CNT_W-1:0]                issue_loop_count_id,
  output logic                                 issue_loop_redirect_id,
  output logic                                 issue_loop_hold_id,
  input  logic                                 loop_issue_at_end_id,
  input  logic                                 loop_issue_fault_id,
  input  logic                                 loop_issue_skip_id,
  input  logic [PC_W-1:0]                      loop_issue_seq_pc_id,
  input  loop_state_t                          loop_issue_after_id,
  output logic                                 issue_loop_valid_ex1,
  output logic                                 issue_loop_commit_ex1,
  output loop_state_t                          issue_loop_after_ex1,

  // Vector and mask reads
  output logic [NUM_VRD-1:0][VREG_IDX_W-1:0]   pipe_vrf_rd_idx,
  output logic [NUM_MRD-1:0][MREG_IDX_W-1:0]   pipe_vrf_mrd_idx,
  input  logic [NUM_MRD-1:0][VBYTES-1:0]       vrf_pipe_mrd_data,

  // Slot units
  output lsu_uop_t                             pipe_lsu_uop,
  output valu_uop_t                            pipe_valu_uop,
  output ccu_uop_t                             pipe_ccu_uop,
  output dma_uop_t                             pipe_dma_uop,
  output sreg_wr_t                             issue_all_dmwait_wr_ex1,
  output logic                                 pipe_all_commit,
  input  logic                                 lsu_pipe_ready,
  input  logic                                 ccu_pipe_ready,
  input  logic                                 dma_pipe_ready,
  input  fault_t                               dma_pipe_fault,
  output logic [SEQ_W-1:0]                     issue_guard_seq,
  input  logic                                 guard_issue_hold,
  input  logic [NUM_CRC_CTX-1:0]               ccu_pipe_ctx_inuse,
  input  logic [NUM_CRC_CTX-1:0]               ccu_pipe_ctx_wide,
  input  logic                                 ccu_pipe_vwr_due,
  input  fault_t                               lsu_pipe_fault,
  input  fault_t                               ccu_pipe_fault,
  input  logic                                 lsu_pipe_store_pending,

  // Doorbells and trace
  output db_update_t                           pipe_host_db_set,
  output db_update_t                           pipe_host_db_clr,
  output commit_t                              pipe_trace_commit,
  output logic                                 issue_all_busy
);

  logic                  id_valid_q;
  logic [PC_W-1:0]       id_pc_q;
  // Syllables for field slicing, the decoder reads the rest
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SYL_W-1:0]      syl1_id;
  logic [SYL_W-1:0]      syl2_id;
  logic [SYL_W-1:0]      syl3_id;
  /* verilator lint_on UNUSEDSIGNAL */
  id_dec_t               dec_if;
  id_dec_t               dec_raw_id;
  id_dec_t               dec_id;
  logic                  ex1_valid_q;
  ex1_t                  ex1_d;
  logic [SEQ_W-1:0]      seq_q;

  logic                  s3_wide_id;
  logic                  s3_two_id;
  logic                  s3_command_id;
  logic                  s1_engine_id;
  logic [NUM_SLOTS-1:0]  conflict_id;
  logic                  ctl_at_end_id;
  fault_t [NUM_SLOTS-1:0] slot_fault_id;
  logic                  vcupd_hold_id;
  logic                  stall_id;
  logic                  issue_id;
  logic                  load_id;

  logic [XLEN-1:0]       rt_raw_id;
  logic [XLEN-1:0]       rs_raw_id;
  logic                  cond_id;
  logic                  taken_id;
  logic                  mispredict_id;
  logic                  redirect_sel_id;
  logic [PC_W-1:0]       pc_plus1_id;
  logic [PC_W-1:0]       target_id;
  logic [PC_W-1:0]       skip_pc_id;
  logic [PC_W-1:0]       next_pc_id;
  logic [PC_W-1:0]       join_id;

  logic                  act_id;
  logic                  act_switch_id;
  logic                  act_pop_id;
  logic                  act_redirect_id;
  logic                  div_keeps_top_id;
  logic                  sent_q;
  logic [PC_W-1:0]       act_next_pc_id;
  logic [NUM_LANES-1:0]  div_lanes_id;
  logic [NUM_LANES-1:0]  div_taken_id;
  logic [NUM_LANES-1:0]  div_other_id;
  logic                  div_idle_id;
  logic                  div_split_id;
  logic                  div_join_side_id;
  logic                  div_to_f_id;
  logic                  div_park_id;
  logic                  div_push_id;
  logic                  stack_fault_id;
  div_op_e               div_op_id;
  div_entry_t            div_entry_id;
  logic [NUM_LANES-1:0]  div_exec_id;

  logic                  fault_ex1;
  logic                  ex1_enter_id;
  // The bound checkers read the EX1 record, commit and kill here, while ID reads only a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  ex1_t                  ex1_q;
  logic                  commit_ex1;
  logic                  kill_ex1;
  /* verilator lint_on UNUSEDSIGNAL */

  // ID register
  assign load_id = fetch_issue_valid_if && issue_fetch_take_id && !issue_fetch_redirect_id;
  assign issue_fetch_take_id = !id_valid_q || issue_id || act_switch_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_valid_q <= 1'b0;
    end else if (!run_issue_running) begin
      id_valid_q <= 1'b0;
    end else if (load_id) begin
      id_valid_q <= 1'b1;
    end else if (issue_id || act_switch_id) begin
      id_valid_q <= 1'b0;
    end
  end

  // Note that fetch already went to the second path, marked in IF or sent by a pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
    end else if (load_id) begin
      sent_q <= fetch_issue_switch_if;
    end else if (act_pop_id && lane_issue_chain_id) begin
      sent_q <= 1'b1;
    end
  end

  // Decode in IF and register the result with the adds made there, so ID starts from flops
  bmt_decode u_decode (
    .id_bundle    (fetch_issue_bundle_if),
    .dec_issue_id (dec_if)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_pc_q <= '0;
      pc_plus1_id <= '0;
      target_id <= '0;
      skip_pc_id <= '0;
      join_id <= '0;
      issue_scalar_rs_sel_id <= '0;
      issue_scalar_rt_sel_id <= '0;
      syl1_id <= '0;
      syl2_id <= '0;
      syl3_id <= '0;
      dec_raw_id <= '0;
    end else if (load_id) begin
      id_pc_q <= fetch_issue_pc_if;
      pc_plus1_id <= fetch_issue_next_if;
      target_id <= fetch_issue_target_if;
      skip_pc_id <= fetch_issue_skip_if;
      join_id <= fetch_issue_join_if;
      issue_scalar_rs_sel_id <= SREG_ONE_HOT0 << fetch_issue_bundle_if.syl0.rd;
      issue_scalar_rt_sel_id <= SREG_ONE_HOT0 << fetch_issue_bundle_if.syl0.ra;
      syl1_id <= fetch_issue_bundle_if.syl1;
      syl2_id <= fetch_issue_bundle_if.syl2;
      syl3_id <= fetch_issue_bundle_if.syl3;
      dec_raw_id <= dec_if;
    end
  end

  // Size the CRC result from the context width
  assign s3_wide_id = ccu_pipe_ctx_wide[dec_raw_id.s3_ctx];
  assign s3_two_id = dec_raw_id.s3_both || (dec_raw_id.s3_crc && s3_wide_id);
  assign s3_command_id = dec_raw_id.s3_ccmd
      && ((dec_raw_id.s3_both && s3_wide_id) || (s3_two_id && syl3_id[25:21] == 5'd31));

  always_comb begin
    dec_id = dec_raw_id;
    dec_id.swr_used[SWR_S3_HI] = dec_raw_id.s3_ccmd && s3_two_id && (syl3_id[25:21] != 5'd31);
  end

  // Find two writes of one register, charged to the lower slot
  always_comb begin
    conflict_id = '0;
    for (int first = 0; first < NUM_SWR; first++) begin
      for (int second = 0; second < NUM_SWR; second++) begin
        if (SWR_SLOT[second] > SWR_SLOT[first] && dec_id.swr_used[first] && dec_id.swr_used[second]
            && dec_id.swr_idx[first] == dec_id.swr_idx[second] && dec_id.swr_idx[first] != '0) begin
          conflict_id[SWR_SLOT[first]] = 1'b1;
        end
      end
    end
    for (int first = 0; first < 3; first++) begin
      for (int second = first + 1; second < 3; second++) begin
        if (dec_id.vwr_used[first] && dec_id.vwr_used[second]
            && dec_id.vwr_idx[first] == dec_id.vwr_idx[second]) begin
          conflict_id[first+1] = 1'b1;
        end
      end
    end
  end

  // Rank faults within each slot
  assign ctl_at_end_id = loop_issue_at_end_id
      && (dec_id.s0_ctl inside {CTL_BCOND, CTL_BMASK, CTL_JUMP, CTL_JR, CTL_LOOP, CTL_LOOPI, CTL_DIV});

  always_comb begin
    slot_fault_id = '0;
    if (dec_id.illegal[0] || ctl_at_end_id) begin
      slot_fault_id[0] = '{valid: 1'b1, cause: FAULT_ILLEGAL};
    end else if (conflict_id[0]) begin
      slot_fault_id[0] = '{valid: 1'b1, cause: FAULT_CONFLICT};
    end else if (loop_issue_fault_id) begin
      slot_fault_id[0] = '{valid: 1'b1, cause: FAULT_LOOP};
    end else if (stack_fault_id) begin
      slot_fault_id[0] = '{valid: 1'b1, cause: FAULT_STACK};
    end
    for (int slot = 1; slot < 3; slot++) begin
      if (dec_id.illegal[slot]) begin
        slot_fault_id[slot] = '{valid: 1'b1, cause: FAULT_ILLEGAL};
      end else if (conflict_id[slot]) begin
        slot_fault_id[slot] = '{valid: 1'b1, cause: FAULT_CONFLICT};
      end
    end
    if (!slot_fault_id[1].valid && dec_id.s1_dma && (syl1_id[20:16] == 5'd31)) begin
      slot_fault_id[1] = '{valid: 1'b1, cause: FAULT_COMMAND};
    end
    if (dec_id.illegal[3]) begin
      slot_fault_id[3] = '{valid: 1'b1, cause: FAULT_ILLEGAL};
    end else if (s3_command_id) begin
      slot_fault_id[3] = '{valid: 1'b1, cause: FAULT_COMMAND};
    end
  end

  // Keep a vcupd off the CRC unit's vector write port when a guard write takes it. The notice
  // comes from a flop two cycles ahead of that write, and vcupd writes two cycles after its issue.
  assign vcupd_hold_id = dec_id.s3_vcupd && ccu_pipe_vwr_due;

  // Hold the whole bundle on any hazard
  assign stall_id = sb_issue_hazard_id
      || guard_issue_hold
      || (dec_id.active[1] && !s1_engine_id && !lsu_pipe_ready)
      || (dec_id.s1_dma && !dma_pipe_ready)
      || (dec_id.active[3] && !ccu_pipe_ready)
      || (dec_id.s3_cctx && ccu_pipe_ctx_inuse[dec_id.s3_ctx])
      || ((dec_id.s3_ccmd || dec_id.s3_vguard) && ex1_valid_q && ex1_q.cctx && (ex1_q.cctx_ctx == dec_id.s3_ctx))
      || vcupd_hold_id
      || (dec_id.s0_dbset && (lsu_pipe_store_pending || (ex1_valid_q && ex1_q.has_store)));

  // A bundle at the top entry's reconvergence PC waits while a switch or a pop goes ahead of it
  assign act_id = id_valid_q && run_issue_running && lane_issue_reconv_id;
  assign act_switch_id = act_id && lane_issue_top_id.second;
  assign act_pop_id = act_id && !lane_issue_top_id.second;
  assign act_next_pc_id = lane_issue_top_id.second ? lane_issue_top_id.second_pc : id_pc_q;
  assign act_redirect_id = (act_switch_id && !sent_q) || (act_pop_id && lane_issue_chain_id);

  // Hold off the switch in IF while ID may change the top entry's join or second path. A
  // divergent branch with a target at its own join, which is the top entry's join, can only
  // park lanes or change nothing, so it does not hold the switch off.
  assign div_keeps_top_id = (dec_raw_id.s0_div_t_is_j || dec_raw_id.s0_div_f_is_j) && lane_issue_join_top_id;
  assign issue_fetch_stack_busy_id = id_valid_q
      && (((dec_raw_id.s0_ctl == CTL_DIV) && !div_keeps_top_id) || (dec_raw_id.s0_ctl == CTL_DPOP)
          || lane_issue_reconv_id);

  assign issue_id = id_valid_q && run_issue_running && !run_issue_bp_id && !stall_id && !lane_issue_reconv_id;

  // Split the active lanes of a divergent branch
  assign div_lanes_id = dec_id.s0_div_all ? lane_issue_all_lanes_id : lane_issue_any_lanes_id;
  assign div_taken_id = lane_issue_exec_id & div_lanes_id;
  assign div_other_id = lane_issue_exec_id & ~div_lanes_id;
  assign div_idle_id = lane_issue_exec_id == '0;
  assign div_split_id = (div_taken_id != '0) && (div_other_id != '0) && !dec_id.s0_div_t_is_f;
  assign div_join_side_id = dec_id.s0_div_t_is_j || dec_id.s0_div_f_is_j;
  assign div_to_f_id = !div_idle_id && (div_other_id != '0)
      && ((div_taken_id == '0) || (div_split_id && dec_id.s0_div_t_is_j));
  assign div_park_id = div_split_id && div_join_side_id && lane_issue_join_top_id;
  assign div_push_id = div_split_id && !div_park_id;

  assign stack_fault_id = ((dec_id.s0_ctl == CTL_DIV) && div_push_id && (lane_issue_depth_id == DIV_DEPTH_W'(DIV_DEPTH)))
      || ((dec_id.s0_ctl == CTL_DPOP) && (lane_issue_depth_id == '0));

  // Build the stack update and the new EXEC
  always_comb begin
    div_op_id = DIV_NONE;
    div_entry_id = '0;
    div_exec_id = lane_issue_exec_id;
    if (dec_id.s0_ctl == CTL_DPOP) begin
      div_op_id = DIV_POP;
      div_exec_id = lane_issue_top_id.restore;
    end else if (dec_id.s0_ctl == CTL_DIV && div_split_id) begin
      div_exec_id = (div_join_side_id && dec_id.s0_div_t_is_j) ? div_other_id : div_taken_id;
      if (div_park_id) begin
        div_op_id = DIV_PARK;
        div_entry_id.restore = dec_id.s0_div_t_is_j ? div_taken_id : div_other_id;
      end else begin
        div_op_id = DIV_PUSH;
        div_entry_id.join_pc = join_id;
        div_entry_id.restore = lane_issue_exec_id;
        div_entry_id.second = !div_join_side_id;
        if (!div_join_side_id) begin
          div_entry_id.second_pc = pc_plus1_id;
          div_entry_id.second_mask = div_other_id;
        end
      end
    end
  end

  // Resolve the branch from unforwarded register values
  assign rt_raw_id = scalar_issue_rt_id;
  assign rs_raw_id = scalar_issue_rs_id;

  always_comb begin
    case (dec_id.s0_cond)
      3'd0: cond_id = rs_raw_id == rt_raw_id;
      3'd1: cond_id = rs_raw_id != rt_raw_id;
      3'd2: cond_id = $signed(rs_raw_id) < $signed(rt_raw_id);
      3'd3: cond_id = $signed(rs_raw_id) >= $signed(rt_raw_id);
      3'd4: cond_id = rs_raw_id < rt_raw_id;
      3'd5: cond_id = rs_raw_id >= rt_raw_id;
      3'd6: cond_id = lane_issue_any_id;
      default: cond_id = lane_issue_all_id;
    endcase
  end

  assign taken_id = ((dec_id.s0_ctl == CTL_BCOND || dec_id.s0_ctl == CTL_BMASK) && cond_id)
      || dec_id.s0_ctl == CTL_JUMP;
  assign mispredict_id = ((dec_id.s0_ctl == CTL_BCOND || dec_id.s0_ctl == CTL_BMASK)
                           && (cond_id != dec_id.s0_hint))
      || ((dec_id.s0_ctl == CTL_DIV) && (div_idle_id || (div_to_f_id == dec_id.s0_hint)));
  assign redirect_sel_id = mispredict_id
      || (dec_id.s0_ctl inside {CTL_JR, CTL_LOOP, CTL_LOOPI, CTL_LBRK});

  assign issue_fetch_redirect_id = (issue_id && redirect_sel_id) || act_redirect_id;

  // Pick the redirect target without waiting for the condition
  always_comb begin
    case (dec_id.s0_ctl)
      CTL_JR: issue_fetch_target_id = rt_raw_id[PC_W-1:0];
      CTL_DIV: issue_fetch_target_id = div_idle_id ? join_id : (dec_id.s0_hint ? pc_plus1_id : target_id);
      CTL_LOOP, CTL_LOOPI: issue_fetch_target_id = loop_issue_skip_id ? skip_pc_id : pc_plus1_id;
      CTL_BCOND, CTL_BMASK: issue_fetch_target_id = dec_id.s0_hint ? pc_plus1_id : target_id;
      default: issue_fetch_target_id = pc_plus1_id;
    endcase
    if (lane_issue_reconv_id) begin
      issue_fetch_target_id = lane_issue_top_id.second ? lane_issue_top_id.second_pc
                                                       : lane_issue_next_id.second_pc;
    end
  end

  // Architectural next PC of the bundle
  always_comb begin
    case (dec_id.s0_ctl)
      CTL_JUMP: next_pc_id = target_id;
      CTL_BCOND, CTL_BMASK: next_pc_id = taken_id ? target_id : pc_plus1_id;
      CTL_DIV: next_pc_id = div_idle_id ? join_id : (div_to_f_id ? pc_plus1_id : target_id);
      CTL_JR, CTL_LOOP, CTL_LOOPI, CTL_LBRK: next_pc_id = issue_fetch_target_id;
      default: next_pc_id = loop_issue_seq_pc_id;
    endcase
  end

  // Loop control, the adds were made in IF
  assign issue_loop_pc_id = id_pc_q;
  assign issue_loop_next_id = pc_plus1_id;
  assign issue_loop_last_id = target_id;
  assign issue_loop_ctl_id = dec_id.s0_ctl;
  assign issue_loop_count_id = (dec_id.s0_ctl == CTL_LOOPI) ? LOOP_CNT_W'(dec_id.s0_loopi_count) : rt_raw_id;
  assign issue_loop_redirect_id = issue_fetch_redirect_id;
  assign issue_loop_hold_id = act_id;

  // Reconvergence check of the next ID bundle
  assign issue_lane_load_id = load_id;
  assign issue_lane_pc_id = id_pc_q;
  assign issue_lane_join_id = join_id;
  assign issue_lane_push_id = issue_id && (dec_id.s0_ctl == CTL_DIV) && div_push_id;
  assign issue_lane_push_entry_id = div_entry_id;
  assign issue_lane_pop_id = (issue_id && (dec_id.s0_ctl == CTL_DPOP)) || act_pop_id;
  assign issue_lane_switch_id = act_switch_id;

  // Register reads
  assign issue_scalar_rd_idx_id = dec_id.srd_idx;
  assign pipe_vrf_rd_idx = dec_id.vrd_idx;
  assign pipe_vrf_mrd_idx = dec_id.mrd_idx;

  // Scoreboard
  assign issue_sb_dec_id = dec_id;
  assign issue_sb_issue_id = issue_id;
  always_comb begin
    issue_sb_bypass_id = '0;
    if (ex1_valid_q && ex1_q.s0_wr) begin
      issue_sb_bypass_id[ex1_q.s0_rd] = 1'b1;
    end
  end

  // Slot-1 micro-op, for the load-store unit unless it is a DMA command or dmwait
  assign s1_engine_id = dec_id.s1_dma || dec_id.s1_dmwait;

  always_comb begin
    pipe_lsu_uop.valid = issue_id && dec_id.active[1] && !s1_engine_id;
    pipe_lsu_uop.op = op1_e'(syl1_id[31:26]);
    pipe_lsu_uop.dst = syl1_id[25:21];
    pipe_lsu_uop.base = scalar_issue_rd_data_id[SRD_S1_BASE];
    pipe_lsu_uop.offset = dec_id.s1_offset;
    pipe_lsu_uop.store_data = scalar_issue_rd_data_id[SRD_S1_DATA];
    pipe_lsu_uop.mask = vrf_pipe_mrd_data[MRD_S1];
    pipe_lsu_uop.exec = lane_issue_exec_id;
    pipe_lsu_uop.seq = seq_q;
  end

  // DMA command, with the host address from a register pair
  always_comb begin
    pipe_dma_uop.valid = issue_id && dec_id.s1_dma;
    pipe_dma_uop.op = dma_op_e'(syl1_id[27:26]);
    pipe_dma_uop.tag = dec_id.s1_tag;
    pipe_dma_uop.host_addr = {scalar_issue_rd_data_id[SRD_S1_HIGH], scalar_issue_rd_data_id[SRD_S1_BASE]};
    pipe_dma_uop.dmem_addr = dec_id.srd_used[SRD_S1_LEN] ? scalar_issue_rd_data_id[SRD_S1_DATA] : '0;
    pipe_dma_uop.len = dec_id.srd_used[SRD_S1_LEN] ? scalar_issue_rd_data_id[SRD_S1_LEN] : '0;
    pipe_dma_uop.mask = vrf_pipe_mrd_data[MRD_S1];
    pipe_dma_uop.exec = lane_issue_exec_id;
    pipe_dma_uop.seq = seq_q;
  end

  // Slot-2 micro-op
  always_comb begin
    pipe_valu_uop.valid = issue_id && dec_id.active[2];
    pipe_valu_uop.op = op2_e'(syl2_id[31:26]);
    pipe_valu_uop.fn = syl2_id[5:0];
    pipe_valu_uop.size = esz_e'(syl2_id[7:6]);
    pipe_valu_uop.dst = syl2_id[25:21];
    if (dec_id.mwr_used) begin
      pipe_valu_uop.dst = {2'd0, syl2_id[23:21]};
    end
    pipe_valu_uop.scalar = scalar_issue_rd_data_id[SRD_S2];
    case (syl2_id[31:26])
      OP2_VOPI: pipe_valu_uop.imm = {1'b0, syl2_id[15:11]};
      OP2_VFSHI: pipe_valu_uop.imm = syl2_id[5:0];
      OP2_VEXT: pipe_valu_uop.imm = {2'd0, syl2_id[3:0]};
      default: pipe_valu_uop.imm = '0;
    endcase
    pipe_valu_uop.mask = vrf_pipe_mrd_data[MRD_S2_K];
    pipe_valu_uop.mask_a = vrf_pipe_mrd_data[MRD_S2_A];
    pipe_valu_uop.mask_b = vrf_pipe_mrd_data[MRD_S2_B];
    pipe_valu_uop.exec = lane_issue_exec_id;
  end

  // Slot-3 micro-op
  always_comb begin
    pipe_ccu_uop.valid = issue_id && dec_id.active[3];
    pipe_ccu_uop.op = op3_e'(syl3_id[31:26]);
    pipe_ccu_uop.dst = syl3_id[25:21];
    pipe_ccu_uop.opnd_a = scalar_issue_rd_data_id[SRD_S3_A];
    pipe_ccu_uop.opnd_b = scalar_issue_rd_data_id[SRD_S3_B];
    pipe_ccu_uop.opnd_c = scalar_issue_rd_data_id[SRD_S3_C];
    pipe_ccu_uop.ctx = syl3_id[5:4];
    pipe_ccu_uop.mode = ccu_mode_e'(syl3_id[3:2]);
    pipe_ccu_uop.zero_ffff = syl3_id[1];
    pipe_ccu_uop.field = {1'b0, syl3_id[24:21]};
    pipe_ccu_uop.count = syl3_id[3:0];
    pipe_ccu_uop.mask = vrf_pipe_mrd_data[MRD_S3];
    pipe_ccu_uop.exec = lane_issue_exec_id;
    pipe_ccu_uop.seq = seq_q;
  end

  // Build the EX1 record
  always_comb begin
    ex1_d = '0;
    ex1_d.killed = fault_ex1;
    ex1_d.pc = id_pc_q;
    ex1_d.next_pc = next_pc_id;
    ex1_d.seq = seq_q;
    ex1_d.step = run_issue_step_q;
    ex1_d.halt = dec_id.s0_ctl == CTL_HALT;
    ex1_d.slot_fault = slot_fault_id;
    ex1_d.has_s1 = dec_id.active[1] && !s1_engine_id;
    ex1_d.has_dma = dec_id.s1_dma;
    ex1_d.dmwait_wr = dec_id.s1_dmwait && (dec_id.swr_idx[SWR_S1] != '0);
    ex1_d.dmwait_rd = dec_id.swr_idx[SWR_S1];
    ex1_d.dmwait_status = sb_issue_tag_status_id;
    ex1_d.sb_tag = dec_id.s1_dma ? (DMA_TAGS'(1) << dec_id.s1_tag) : '0;
    ex1_d.has_s3 = dec_id.active[3];
    ex1_d.has_store = dec_id.s1_store;
    ex1_d.cctx = dec_id.s3_cctx;
    ex1_d.cctx_ctx = dec_id.s3_ctx;
    ex1_d.s0_wr = dec_id.swr_used[SWR_S0] && (dec_id.swr_idx[SWR_S0] != '0);
    ex1_d.s0_rd = dec_id.swr_idx[SWR_S0];
    ex1_d.s0_res = dec_id.s0_res;
    ex1_d.s0_fn = dec_id.s0_fn;
    if (dec_id.s0_zero_a) begin
      ex1_d.s0_opa = '0;
    end else if (dec_id.s0_jal) begin
      ex1_d.s0_opa = XLEN'(pc_plus1_id);
    end else if (dec_id.s0_exget) begin
      ex1_d.s0_opa = XLEN'(lane_issue_exec_id);
    end else begin
      ex1_d.s0_opa = scalar_issue_rd_data_id[SRD_S0_A];
    end
    ex1_d.s0_opb = dec_id.s0_use_imm ? dec_id.s0_imm : scalar_issue_rd_data_id[SRD_S0_B];
    ex1_d.exec_wr = dec_id.s0_exset || dec_id.s0_exsetr || (div_op_id != DIV_NONE);
    if (dec_id.s0_exset) begin
      ex1_d.exec_value = lane_issue_mask_lanes_id;
    end else if (dec_id.s0_exsetr) begin
      ex1_d.exec_value = scalar_issue_rd_data_id[SRD_S0_A][NUM_LANES-1:0];
    end else begin
      ex1_d.exec_value = div_exec_id;
    end
    ex1_d.div_op = div_op_id;
    ex1_d.div_entry = div_entry_id;
    ex1_d.db_set = dec_id.s0_dbset;
    ex1_d.db_clr = dec_id.s0_dbclr;
    ex1_d.loop_after = loop_issue_after_id;
    ex1_d.sb_sreg = sb_issue_set_sreg_id;
    ex1_d.sb_vreg = sb_issue_set_vreg_id;
    ex1_d.sb_mreg = sb_issue_set_mreg_id;

    // Replace the bundle with its reconvergence step, which writes only EXEC and the stack
    if (lane_issue_reconv_id) begin
      ex1_d = '0;
      ex1_d.killed = fault_ex1;
      ex1_d.pc = id_pc_q;
      ex1_d.next_pc = act_next_pc_id;
      ex1_d.reconv = 1'b1;
      ex1_d.exec_wr = 1'b1;
      if (lane_issue_top_id.second) begin
        ex1_d.div_op = DIV_SWITCH;
        ex1_d.exec_value = lane_issue_top_id.second_mask;
      end else begin
        ex1_d.div_op = DIV_POP;
        ex1_d.exec_value = lane_issue_top_id.restore;
      end
      ex1_d.loop_after = loop_issue_after_id;
    end
  end

  // EX1 stage and commit
  assign ex1_enter_id = issue_id || act_id;

  bmt_issue_commit u_commit (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .issue_commit_load_id   (id_valid_q),
    .issue_commit_valid_id  (ex1_enter_id),
    .issue_commit_record_id (ex1_d),
    .commit_issue_valid_ex1 (ex1_valid_q),
    .commit_issue_record_ex1(ex1_q),
    .commit_issue_fault_ex1 (fault_ex1),
    .commit_issue_commit_ex1(commit_ex1),
    .commit_issue_kill_ex1  (kill_ex1),
    .lsu_pipe_fault         (lsu_pipe_fault),
    .dma_pipe_fault         (dma_pipe_fault),
    .ccu_pipe_fault         (ccu_pipe_fault),
    .issue_run_fault_ex1    (issue_run_fault_ex1),
    .issue_run_commit_ex1   (issue_run_commit_ex1),
    .issue_run_halt_ex1     (issue_run_halt_ex1),
    .issue_run_step_ex1     (issue_run_step_ex1),
    .issue_sb_kill_sreg_ex1 (issue_sb_kill_sreg_ex1),
    .issue_sb_kill_vreg_ex1 (issue_sb_kill_vreg_ex1),
    .issue_sb_kill_mreg_ex1 (issue_sb_kill_mreg_ex1),
    .issue_sb_kill_tag_ex1  (issue_sb_kill_tag_ex1),
    .issue_scalar_wr_ex1    (issue_scalar_wr_ex1),
    .issue_scalar_commit_ex1(issue_scalar_commit_ex1),
    .issue_scalar_rd_ex1    (issue_scalar_rd_ex1),
    .issue_scalar_res_ex1   (issue_scalar_res_ex1),
    .issue_scalar_fn_ex1    (issue_scalar_fn_ex1),
    .issue_scalar_opa_ex1   (issue_scalar_opa_ex1),
    .issue_scalar_opb_ex1   (issue_scalar_opb_ex1),
    .issue_lane_pend_ex1    (issue_lane_pend_ex1),
    .issue_lane_commit_ex1  (issue_lane_commit_ex1),
    .issue_lane_exec_ex1    (issue_lane_exec_ex1),
    .issue_lane_apply_ex1   (issue_lane_apply_ex1),
    .issue_lane_op_ex1      (issue_lane_op_ex1),
    .issue_lane_entry_ex1   (issue_lane_entry_ex1),
    .issue_lane_fault_ex1   (issue_lane_fault_ex1),
    .issue_loop_valid_ex1   (issue_loop_valid_ex1),
    .issue_loop_commit_ex1  (issue_loop_commit_ex1),
    .issue_loop_after_ex1   (issue_loop_after_ex1),
    .issue_all_dmwait_wr_ex1(issue_all_dmwait_wr_ex1),
    .pipe_all_commit        (pipe_all_commit),
    .pipe_host_db_set       (pipe_host_db_set),
    .pipe_host_db_clr       (pipe_host_db_clr),
    .pipe_trace_commit      (pipe_trace_commit)
  );

  assign issue_guard_seq = seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (issue_id) begin
      seq_q <= seq_q + SEQ_W'(1);
    end
  end

  assign issue_run_valid_id = id_valid_q && run_issue_running && !lane_issue_reconv_id;
  assign issue_run_pc_id = id_pc_q;
  assign issue_run_issue_id = issue_id;
  assign issue_run_act_id = act_id;
  assign issue_run_halt_id = dec_id.s0_ctl == CTL_HALT;
  assign issue_run_next_pc_id = lane_issue_reconv_id ? act_next_pc_id : next_pc_id;

  assign issue_all_busy = id_valid_q || ex1_valid_q;

endmodule

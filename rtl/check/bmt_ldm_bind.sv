// Checker binds of the data memory

bind bmt_ldm bmt_ldm_chk u_ldm_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .all_ldm_req_valid   (all_ldm_req_valid),
  .ldm_all_req_ready   (ldm_all_req_ready),
  .all_ldm_req         (all_ldm_req),
  .ldm_all_rsp         (ldm_all_rsp),
  .decode_window_entry (decode_window_entry),
  .periph_ldm_ing_valid(periph_ldm_ing_valid),
  .periph_ldm_ing_addr (periph_ldm_ing_addr),
  .periph_ldm_ing_strb (periph_ldm_ing_strb),
  .periph_ldm_ing_data (periph_ldm_ing_data),
  .ing_take            (ing_take),
  .ing_window_take_q   (ing_window_take_q),
  .ing_grant_words     (ing_grant_words),
  .window_issue_grant_q(window_issue_grant_q),
  .issue_ram_en_q      (issue_ram_en_q),
  .issue_ram_word_q    (issue_ram_word_q),
  .ram_return_rdata    (ram_return_rdata),
  .ldm_busy            (ldm_busy),
  .window_slot_alloc   (u_window.slot_alloc),
  .window_lane_pend_q  (u_window.lane_pend_q),
  .window_merge_pend_q (u_window.merge_pend_q),
  .window_block_grant  (u_window.block_grant),
  .window_lane_grant   (u_window.lane_grant),
  .window_return_done  (window_return_done),
  .return_meta_q       (u_return.meta_q[0]),
  .return_block_cap_q  (u_return.block_cap_q[0]),
  .return_lane_cap_q   (u_return.lane_cap_q[0]),
  .return_lane_sb_q    (u_return.lane_sb_q[0])
);

bind bmt_ldm_window bmt_ldm_window_chk #(
  .LANE_PAYLOAD_W($bits(lane_slot_q[0]))
) u_window_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .slot_valid_q       (slot_valid_q),
  .slot_alloc         (slot_alloc),
  .slot_done          (slot_done),
  .slot_grant         (slot_grant),
  .lane_grant         (lane_grant),
  .lane_pend_q        (lane_pend_q),
  .merge_pend_q       (merge_pend_q),
  .lane_first_q       (lane_first_q),
  .lane_cand_q        (lane_cand_q),
  .lane_prior         (lane_prior),
  .merge_write        (merge_write),
  .lane_hot           (lane_hot),
  .ingress_window_take(ingress_window_take),
  .older_q            (older_q),
  .lane_slot_q        (lane_slot_q),
  .slot_words         (slot_words),
  .slot_meta          (slot_meta)
);

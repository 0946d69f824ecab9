// Checker bind of the window's grant order

bind bmt_ldm_window bmt_window_order_chk u_order_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .slot_alloc          (slot_alloc),
  .slot_done           (slot_done),
  .slot_valid_q        (slot_valid_q),
  .slot_cand           (slot_cand),
  .slot_grant          (slot_grant),
  .block_pend_q        (block_pend_q),
  .block_grant         (block_grant),
  .lane_pend_q         (lane_pend_q[LANE_SLOTS-1:0]),
  .lane_grant          (lane_grant),
  .merge_pend_q        (merge_pend_q),
  .lane_hot            (lane_hot),
  .ingress_window_take (ingress_window_take)
);

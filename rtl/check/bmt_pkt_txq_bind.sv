// Checker bind of the transmit queue

bind bmt_pkt_txq bmt_pkt_txq_chk u_txq_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .push             (push),
  .port_txq_lane_en (port_txq_lane_en),
  .lane_rank        (lane_rank),
  .push_count       (push_count),
  .lane_desc        (lane_desc),
  .txq_port_free    (txq_port_free),
  .head_q           (head_q),
  .tail_q           (tail_q),
  .count_q          (count_q),
  .bank_lane_hit    (bank_lane_hit),
  .bank_rd_en       (bank_rd_en),
  .bank_rd_addr     (bank_rd_addr),
  .bypass_q         (bypass_q),
  .txq_egr_valid    (txq_egr_valid),
  .txq_egr_desc     (txq_egr_desc),
  .egr_txq_pop      (egr_txq_pop)
);

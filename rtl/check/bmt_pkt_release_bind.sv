// Checker bind of the ring release

bind bmt_pkt_egr_rd bmt_pkt_release_chk u_release_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .egr_txq_pop     (egr_txq_pop),
  .txq_egr_desc    (txq_egr_desc),
  .rel_rxq_release (rel_rxq_release),
  .rel_rxq_fid     (rel_rxq_fid),
  .rxq_rel_present (rxq_rel_present),
  .rxq_rel_done    (rxq_rel_done),
  .core_egr_order  (core_egr_order)
);

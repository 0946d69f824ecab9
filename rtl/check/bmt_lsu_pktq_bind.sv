// Checker bind of the queue-instruction queue

bind bmt_lsu_pktq bmt_lsu_pktq_chk u_pktq_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .write_ex1  (write_ex1),
  .push_ex1   (push_ex1),
  .entry_ex1  (entry_ex1),
  .head_ptr_q (head_ptr_q),
  .tail_ptr_q (tail_ptr_q),
  .count_q    (count_q),
  .read       (read),
  .read_ptr   (read_ptr),
  .bypass_q   (bypass_q),
  .head       (head),
  .head_valid (head_valid),
  .take       (take)
);

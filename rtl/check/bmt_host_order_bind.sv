// Checker bind of the host port's write order and read buffer

bind bmt_host bmt_host_order_chk u_order_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .reg_wr_valid  (awr_all_wr_valid),
  .wbuf_push     (awr_wbuf_valid && wbuf_awr_ready),
  .wbuf_push_ptr (awr_wbuf_entry.ptr),
  .wbuf_retire   (mport_wbuf_retire),
  .fetch_issue   (rbuf_mport_valid && mport_rbuf_ready),
  .fetch_ptr     (rbuf_mport_ptr),
  .fetch_slot    (rbuf_mport_slot),
  .read_take     (rbuf_ard_valid && ard_rbuf_ready),
  .read_error    (rbuf_ard_error),
  .read_ptr      (rbuf_regs_rptr),
  .read_slot     (u_rbuf.head_q)
);

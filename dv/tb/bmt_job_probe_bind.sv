// Job frame probe binding, lookaside build

bind bmt_pkt_port bmt_job_probe u_job_probe (
  .clk       (clk),
  .core_rst_n(core_rst_n),
  .rx_tvalid (rx_tvalid),
  .rx_tready (rx_tready),
  .rx_tlast  (rx_tlast),
  .rx_tuser  (rx_tuser)
);

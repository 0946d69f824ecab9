// Checker bind of every flop FIFO

bind bmt_fifo bmt_fifo_chk #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_fifo_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .flush     (flush),
  .in_valid  (in_valid),
  .in_ready  (in_ready),
  .in_data   (in_data),
  .out_valid (out_valid),
  .out_ready (out_ready),
  .out_data  (out_data)
);

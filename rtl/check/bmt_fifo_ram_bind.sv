// Checker bind of every RAM FIFO

// The head register holds one entry beyond the RAM's depth
bind bmt_fifo_ram bmt_fifo_chk #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH + 1)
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

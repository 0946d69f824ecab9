// Checker bind of every reorder buffer RAM

bind bmt_rob_ram bmt_rob_ram_chk #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH)
) u_rob_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .fill_valid   (fill_valid),
  .fill_idx     (fill_idx),
  .fill_data    (fill_data),
  .entry_filled (entry_filled),
  .head_idx     (head_idx),
  .head_pop     (head_pop),
  .head_data    (head_data),
  .read         (read),
  .capture      (capture)
);

// Checker bind of the memory master IDs in the lookaside build

bind bmt_mem_arb bmt_mem_id_chk #(
  .SHARED_ID_FIRST(32'(bmt_job_pkg::JOB_ID_FIRST))
) u_mem_id_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .core_live   (core_rst_n),
  .mem_awid    (mem_awid),
  .mem_awvalid (mem_awvalid),
  .mem_awready (mem_awready),
  .mem_bid     (mem_bid),
  .mem_bvalid  (mem_bvalid),
  .mem_bready  (mem_bready),
  .mem_arid    (mem_arid),
  .mem_arvalid (mem_arvalid),
  .mem_arready (mem_arready),
  .mem_rid     (mem_rid),
  .mem_rlast   (mem_rlast),
  .mem_rvalid  (mem_rvalid),
  .mem_rready  (mem_rready)
);

// Checker binds of the table DMA's IDs and tags

bind bmt_dma_idpool bmt_dma_id_chk #(
  .IDS  (IDS),
  .ID_W (ID_W)
) u_id_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .alloc_valid  (alloc_valid),
  .alloc_id     (alloc_id),
  .free_valid   (free_valid),
  .free_id      (free_id),
  .drop_valid   (drop_valid),
  .drop_id      (drop_id),
  .pool_avail   (pool_avail),
  .pool_free_id (pool_free_id),
  .pool_empty   (pool_empty)
);

bind bmt_dma_axi bmt_mem_id_chk #(
  .READ_ID_FIRST  (0),
  .READ_ID_END    (bmt_dma_pkg::DMA_RD_IDS),
  .WRITE_ID_FIRST (bmt_dma_pkg::DMA_WR_ID_BASE),
  .WRITE_ID_END   (bmt_dma_pkg::DMA_WR_ID_BASE + bmt_dma_pkg::DMA_WR_IDS),
  .READS_MAX      (bmt_dma_pkg::DMA_RD_IDS)
) u_mem_id_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .core_live   (core_axi_live),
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

// Checker bind of the CRC reader

bind bmt_ccu_reader bmt_ccu_reader_chk #(
  .DMEM_BYTES(DMEM_BYTES)
) u_reader_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cmdq_rd_entry        (cmdq_rd_entry),
  .cmdq_rd_wr_ptr       (cmdq_rd_wr_ptr),
  .rd_cmdq_advance      (rd_cmdq_advance),
  .rd_cmdq_advance_idx  (rd_cmdq_advance_idx),
  .rd_cmdq_advance_block(rd_cmdq_advance_block),
  .rd_cmdq_next_start   (rd_cmdq_next_start),
  .rd_cmdq_release      (rd_cmdq_release),
  .rd_cmdq_release_idx  (rd_cmdq_release_idx),
  .rd_cmdq_null_release (rd_cmdq_null_release),
  .rd_cmdq_null_idx     (rd_cmdq_null_idx),
  .ccu_ldm_req_valid    (ccu_ldm_req_valid),
  .ldm_ccu_req_ready    (ldm_ccu_req_ready),
  .ccu_ldm_req          (ccu_ldm_req),
  .lsu_ccu_pending_valid(lsu_ccu_pending_valid),
  .periph_ccu_ring      (periph_ccu_ring),
  .rob_room             (rob_room)
);

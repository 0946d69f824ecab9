// Unperformed access tracker checker binding

bind bmt_lsu_order bmt_lsu_order_chk #(
  .FLIGHT_DEPTH(FLIGHT_DEPTH),
  .FLIGHT_PTR_W(FLIGHT_PTR_W)
) u_lsu_order_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .ccu_order_unread   (ccu_order_unread),
  .ccu_order_req_take (ccu_order_req_take),
  .ccu_order_rsp_valid(ccu_order_rsp_valid),
  .rsp_slot           (rsp_slot),
  .flight_busy_q      (flight_busy_q),
  .flight_seq_q       (flight_seq_q),
  .wr_ptr_q           (wr_ptr_q),
  .rd_ptr_q           (rd_ptr_q),
  .lsu_order_valid    (lsu_order_valid),
  .dma_order_valid    (dma_order_valid),
  .dma_order_seq      (dma_order_seq),
  .order_perform_valid(order_perform_valid),
  .order_perform_seq  (order_perform_seq)
);

// Load-store unit checker binding

bind bmt_lsu bmt_lsu_chk #(
    .DMEM_BYTES(DMEM_BYTES)
) u_lsu_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_lsu_uop          (pipe_lsu_uop),
    .pipe_all_commit       (pipe_all_commit),
    .lsu_pipe_ready        (lsu_pipe_ready),
    .lsu_pipe_fault        (lsu_pipe_fault),
    .lsu_pipe_store_pending(lsu_pipe_store_pending),
    .lsu_pipe_sreg_wr      (lsu_pipe_sreg_wr),
    .lsu_vrf_wr            (lsu_vrf_wr),
    .lsu_ldm_req_valid     (lsu_ldm_req_valid),
    .ldm_lsu_req_ready     (ldm_lsu_req_ready),
    .lsu_ldm_req           (lsu_ldm_req),
    .ldm_lsu_rsp           (ldm_lsu_rsp),
    .lsu_ccu_pending_valid (lsu_ccu_pending_valid),
    .lsu_ccu_pending_seq   (lsu_ccu_pending_seq),
    .lsu_busy              (lsu_busy),
    .lsu_pkt_cmd_valid     (lsu_pkt_cmd_valid),
    .pkt_lsu_cmd_ready     (pkt_lsu_cmd_ready),
    .lsu_pkt_cmd           (lsu_pkt_cmd),
    .pkt_lsu_rsp           (pkt_lsu_rsp),
    .uop_ex1               (uop_ex1),
    .access_ex1            (access_ex1),
    .push_ex1              (push_ex1),
    .entry_ex1             (entry_ex1),
    .queue_count           (queue_count),
    .queue_pop             (u_queue.pop),
    .tag_busy              (u_queue.tag_busy_q),
    .periph_lsu_ring       (periph_lsu_ring),
    .queue_issue           (u_queue.issue),
    .queue_head            (u_queue.head),
    .pktq_push_ex1         (pktq_push_ex1),
    .pktq_entry_ex1        (pktq_entry_ex1)
);

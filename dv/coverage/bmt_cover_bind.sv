// Cover point bindings of both builds

// Fill of every queue and buffer
bind bmt_fifo bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (!in_ready),
    .empty (!out_valid)
);

bind bmt_fifo_ram bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (!in_ready),
    .empty (!out_valid)
);

bind bmt_host_wbuf bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (!wbuf_awr_ready),
    .empty (count == '0)
);

bind bmt_host_rbuf bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (count_q == CNT_W'(RBUF_DEPTH)),
    .empty (count_q == '0)
);

// The instruction read slot counts as full when it takes a read in the cycle its own returns
bind bmt_host_mport bmt_cover_queue u_cover_slot (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (imem_return_valid_q && imem_read_accept),
    .empty (!imem_return_valid_q)
);

bind bmt_ccu_cmdq bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (count_q == (CCU_CMDQ_IDX_W + 1)'(CCU_CMDQ_DEPTH)),
    .empty (count_q == '0)
);

bind bmt_ccu_reader bmt_cover_queue u_cover_rob_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (!rob_room),
    .empty (rob_count == '0)
);

bind bmt_lsu_queue bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (count_q == LSU_QUEUE_CNT_W'(LSU_QUEUE_DEPTH)),
    .empty (count_q == '0)
);

bind bmt_lsu_pktq bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (count_q == LSU_PKTQ_CNT_W'(LSU_PKTQ_DEPTH)),
    .empty (count_q == '0)
);

bind bmt_dma_idpool bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (pool_empty),
    .empty (out_q == '0)
);

bind bmt_dma_cmd bmt_cover_queue u_cover_tag_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (active_q == '1),
    .empty (active_q == '0)
);

bind bmt_ldm_window bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (slot_valid_q == '1),
    .empty (slot_valid_q == '0)
);

bind bmt_pkt_rxq bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (rxq_ing_full),
    .empty (held_count == '0)
);

bind bmt_pkt_txq bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (count_q == (PKT_TXQ_IDX_W + 1)'(PKT_TXQ_DEPTH)),
    .empty (count_q == '0)
);

bind bmt_pkt_ingress bmt_cover_queue u_cover_ring_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .full  (rxq_ing_held && !ring_room),
    .empty (!rxq_ing_held)
);

bind bmt_ccu_cmdq bmt_cover_event u_cover_csum_odd_odd (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (ex1_cmdq_push && ((ex1_cmdq_cmd.info.mode == CMODE_CSUM) || (ex1_cmdq_cmd.info.mode == CMODE_BOTH))
                  && ex1_cmdq_cmd.lo[0] && ex1_cmdq_cmd.len[0])
);

bind bmt_ccu_reduce bmt_cover_event u_cover_udp_zero (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (rem_valid_r7 && rem_tag_r7.info.zero_ffff && (rem_tag_r7.csum[CCU_CSUM_W-1:0] == '1))
);

bind bmt_issue bmt_cover_event u_cover_bmask_no_lanes (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (issue_id && (dec_id.s0_ctl == CTL_BMASK) && taken_id && (lane_issue_exec_id == '0))
);

bind bmt_issue bmt_cover_event u_cover_div_no_lanes (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (issue_id && (dec_id.s0_ctl == CTL_DIV) && div_idle_id)
);

bind bmt_lsu bmt_cover_gather u_cover_gather (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (lsu_ldm_req_valid),
    .req_ready (ldm_lsu_req_ready),
    .req       (lsu_ldm_req)
);

bind bmt_ccu_reader bmt_cover_event u_cover_ring_wait (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (chk_valid_q && chk_ring_wait)
);

// Divergence stack at its depth
bind bmt_lane_ctrl bmt_cover_event u_cover_depth8 (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (depth_q == DIV_DEPTH_W'(DIV_DEPTH))
);

// Frame ends and error outcomes of the stream ports
bind bmt_pkt_port bmt_cover_stream u_cover_stream (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_tvalid      (rx_tvalid),
    .rx_tready      (rx_tready),
    .rx_tlast       (rx_tlast),
    .rx_tkeep       (rx_tkeep),
    .tx_tvalid      (tx_tvalid),
    .tx_tready      (tx_tready),
    .tx_tlast       (tx_tlast),
    .tx_tkeep       (tx_tkeep),
    .tx_tuser       (tx_tuser),
    .ing_rxq_finish (ing_rxq_finish)
);

// Guard command faults, a full run and the vcupd hold
bind bmt_ccu bmt_cover_event u_cover_guard_count (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (guard_ex1 && count_bad_ex1)
);

bind bmt_ccu bmt_cover_event u_cover_guard_size (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (guard_ex1 && !count_bad_ex1 && ((uop_ex1.opnd_b == '0) || len_bad_ex1))
);

bind bmt_ccu bmt_cover_event u_cover_guard_distance (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (guard_ex1 && (uop_ex1.opnd_b != '0) && (uop_ex1.opnd_c < uop_ex1.opnd_b))
);

bind bmt_ccu bmt_cover_event u_cover_guard_width (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (guard_ex1 && width_bad_ex1)
);

bind bmt_ccu bmt_cover_event u_cover_guard_range (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (guard_ex1 && ccu_pipe_fault.valid && (ccu_pipe_fault.cause == FAULT_RANGE))
);

bind bmt_ccu bmt_cover_event u_cover_guard_eight (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (push_ex1 && guard_ex1 && (uop_ex1.count == 4'd8))
);

bind bmt_issue bmt_cover_event u_cover_vcupd_guard_hold (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (vcupd_hold_id)
);

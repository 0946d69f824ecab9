// Cover point bindings of the lookaside build

// Error outcomes and resets at the top's ports, whose names the probe's ports carry
bind bmt_dsp_lookaside bmt_cover_ports u_cover_ports (
    .*,
    .stream_busy(1'b0)
);

// Jobs in flight
bind bmt_job_slots bmt_cover_queue u_cover_fill (
    .clk   (clk),
    .rst_n (core_rst_n),
    .full  (valid_q == '1),
    .empty (valid_q == '0)
);

// Error outcomes of the job DMA
bind bmt_job_result bmt_cover_job u_cover_job (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .cpl_push   (cpl_push),
    .cpl_status (cpl_in.status)
);

bind bmt_job_regs bmt_cover_event u_cover_cq_full (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (all_regs_sticky_set[JST_CQ_FULL])
);

bind bmt_job_regs bmt_cover_event u_cover_cq_write_error (
    .clk   (clk),
    .rst_n (rst_n),
    .hit   (all_regs_sticky_set[JST_CQ_WR_ERROR])
);

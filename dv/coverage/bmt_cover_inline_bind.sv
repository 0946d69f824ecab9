// Cover point bindings of the inline build

// Error outcomes and resets at the top's ports, whose names the probe's ports carry
bind bmt_dsp_inline bmt_cover_ports u_cover_ports (
    .*,
    .stream_busy(rx_tvalid || tx_tvalid)
);

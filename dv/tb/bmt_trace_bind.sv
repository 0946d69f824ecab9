// Trace probe binding

bind bmt_core bmt_trace_probe u_trace_probe (
  .clk               (clk),
  .core_rst_n        (core_rst_n),
  .pipe_trace_commit (pipe_trace_commit),
  .pipe_host_fault   (pipe_host_fault),
  .pipe_host_event   (pipe_host_event),
  .pipe_trace_sreg_wr(pipe_trace_sreg_wr),
  .pipe_trace_dmwait_wr(pipe_trace_dmwait_wr),
  .lsu_pipe_sreg_wr  (lsu_pipe_sreg_wr),
  .valu_pipe_sreg_wr (valu_pipe_sreg_wr),
  .ccu_pipe_sreg_wr_0(ccu_pipe_sreg_wr[0]),
  .ccu_pipe_sreg_wr_1(ccu_pipe_sreg_wr[1]),
  .lsu_vrf_wr        (lsu_vrf_wr),
  .valu_vrf_wr       (valu_vrf_wr),
  .ccu_vrf_wr        (ccu_vrf_wr),
  .valu_vrf_mwr      (valu_vrf_mwr)
);

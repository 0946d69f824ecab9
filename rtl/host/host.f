rtl/host/bmt_host_pkg.sv
rtl/host/bmt_host_burst.sv
rtl/host/bmt_host_wbuf.sv
rtl/host/bmt_host_rbuf.sv
rtl/host/bmt_host_mport.sv
rtl/host/bmt_host_regs.sv
rtl/host/bmt_runctl.sv
rtl/host/bmt_host_axi_wr.sv
rtl/host/bmt_host_axi_rd.sv
rtl/host/bmt_host.sv

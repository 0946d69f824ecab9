rtl/common/bmt_pkg.sv
rtl/common/bmt_rst_sync.sv
rtl/common/bmt_fifo.sv
rtl/mem/bmt_ram_sp.sv
rtl/mem/bmt_ram_1r1w.sv
rtl/common/bmt_fifo_ram.sv
rtl/common/bmt_axi_drain.sv
rtl/common/bmt_rob_ram.sv

rtl/common/bmt_pkg.sv
rtl/common/bmt_rst_sync.sv
rtl/mem/bmt_ram_sp.sv

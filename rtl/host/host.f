rtl/host/bmt_host.sv

rtl/check/bmt_host_chk.sv
rtl/check/bmt_host_bind.sv
rtl/check/bmt_host_order_chk.sv
rtl/check/bmt_host_order_bind.sv
rtl/check/bmt_fifo_bind.sv

rtl/check/bmt_host_chk.sv
rtl/check/bmt_host_bind.sv

rtl/check/bmt_lsu_chk.sv
rtl/check/bmt_lsu_bind.sv

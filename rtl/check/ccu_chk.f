rtl/check/bmt_ccu_chk.sv
rtl/check/bmt_ccu_reader_chk.sv
rtl/check/bmt_ccu_reader_bind.sv

rtl/check/bmt_ccu_chk.sv

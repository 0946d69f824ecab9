rtl/ccu/bmt_ccu.sv

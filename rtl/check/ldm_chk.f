rtl/check/bmt_ldm_chk.sv
rtl/check/bmt_ldm_window_chk.sv
rtl/check/bmt_ldm_bind.sv
rtl/check/bmt_window_order_chk.sv
rtl/check/bmt_window_order_bind.sv

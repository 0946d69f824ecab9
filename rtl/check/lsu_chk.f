rtl/check/bmt_lsu_chk.sv
rtl/check/bmt_lsu_bind.sv
rtl/check/bmt_lsu_order_chk.sv
rtl/check/bmt_lsu_order_bind.sv
rtl/check/bmt_lsu_pktq_chk.sv
rtl/check/bmt_lsu_pktq_bind.sv

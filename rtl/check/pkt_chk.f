rtl/check/bmt_pkt_chk.sv
rtl/check/bmt_pkt_bind.sv

rtl/check/bmt_fifo_chk.sv
rtl/check/bmt_pkt_chk.sv
rtl/check/bmt_pkt_bind.sv
rtl/check/bmt_pkt_release_chk.sv
rtl/check/bmt_pkt_release_bind.sv
rtl/check/bmt_pkt_txq_chk.sv
rtl/check/bmt_pkt_txq_bind.sv

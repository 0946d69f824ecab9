rtl/pkt/bmt_pkt_pkg.sv
rtl/pkt/bmt_pkt_crc32_table.sv
rtl/pkt/bmt_pkt_crc32.sv
rtl/pkt/bmt_pkt_ingress.sv
rtl/pkt/bmt_pkt_rxq.sv
rtl/pkt/bmt_pkt_txq.sv
rtl/pkt/bmt_pkt_egr_rd.sv
rtl/pkt/bmt_pkt_egr_asm.sv
rtl/pkt/bmt_pkt_track.sv
rtl/pkt/bmt_pkt_port.sv

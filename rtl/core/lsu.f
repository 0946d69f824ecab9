rtl/core/bmt_lsu_pkg.sv
rtl/core/bmt_lsu_agen.sv
rtl/core/bmt_lsu_unread.sv
rtl/core/bmt_lsu_ring.sv
rtl/core/bmt_lsu_queue.sv
rtl/core/bmt_lsu_return.sv
rtl/core/bmt_lsu_pktq.sv
rtl/core/bmt_lsu_order.sv
rtl/core/bmt_lsu.sv

[tasks]
order
order_cover
slot
slot_cover

[options]
order: mode bmc
order: depth 8
order_cover: mode cover
order_cover: depth 8
slot: mode prove
slot: depth 4
slot_cover: mode cover
slot_cover: depth 8

[engines]
smtbmc yices

[script]
order: read_slang -DFORMAL --top bmt_host_order_prop bmt_pkg.sv bmt_host_pkg.sv bmt_fifo.sv bmt_host_burst.sv bmt_host_axi_wr.sv bmt_host_wbuf.sv bmt_host_rbuf.sv bmt_host_order_prop.sv
order: prep -top bmt_host_order_prop
order_cover: read_slang -DFORMAL --top bmt_host_order_prop bmt_pkg.sv bmt_host_pkg.sv bmt_fifo.sv bmt_host_burst.sv bmt_host_axi_wr.sv bmt_host_wbuf.sv bmt_host_rbuf.sv bmt_host_order_prop.sv
order_cover: prep -top bmt_host_order_prop
slot: read_slang -DFORMAL --top bmt_host_slot_prop bmt_pkg.sv bmt_host_pkg.sv bmt_host_mport.sv bmt_host_slot_prop.sv
slot: prep -top bmt_host_slot_prop
slot_cover: read_slang -DFORMAL --top bmt_host_slot_prop bmt_pkg.sv bmt_host_pkg.sv bmt_host_mport.sv bmt_host_slot_prop.sv
slot_cover: prep -top bmt_host_slot_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/host/bmt_host_pkg.sv
../../rtl/common/bmt_fifo.sv
../../rtl/host/bmt_host_burst.sv
../../rtl/host/bmt_host_axi_wr.sv
../../rtl/host/bmt_host_wbuf.sv
../../rtl/host/bmt_host_rbuf.sv
../../rtl/host/bmt_host_mport.sv
bmt_host_order_prop.sv
bmt_host_slot_prop.sv

[tasks]
order
order_cover

[options]
order: mode bmc
order: depth 8
order_cover: mode cover
order_cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bmt_host_order_prop bmt_pkg.sv bmt_host_pkg.sv bmt_fifo.sv bmt_host_burst.sv bmt_host_axi_wr.sv bmt_host_wbuf.sv bmt_host_rbuf.sv bmt_host_order_prop.sv
prep -top bmt_host_order_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/host/bmt_host_pkg.sv
../../rtl/common/bmt_fifo.sv
../../rtl/host/bmt_host_burst.sv
../../rtl/host/bmt_host_axi_wr.sv
../../rtl/host/bmt_host_wbuf.sv
../../rtl/host/bmt_host_rbuf.sv
bmt_host_order_prop.sv

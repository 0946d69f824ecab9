[tasks]
axi
arb

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
axi: read_slang -DFORMAL --top bmt_dma_axi_prop bmt_pkg.sv bmt_dma_pkg.sv bmt_dma_idpool.sv bmt_fifo.sv bmt_axi_drain.sv bmt_dma_axi.sv bmt_dma_axi_prop.sv
arb: read_slang -DFORMAL --top bmt_mem_arb_prop bmt_pkg.sv bmt_pkt_pkg.sv bmt_job_pkg.sv bmt_fifo.sv bmt_mem_arb_req.sv bmt_mem_arb.sv bmt_mem_arb_prop.sv
axi: prep -top bmt_dma_axi_prop
arb: prep -top bmt_mem_arb_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/dma/bmt_dma_pkg.sv
../../rtl/dma/bmt_dma_idpool.sv
../../rtl/common/bmt_axi_drain.sv
../../rtl/dma/bmt_dma_axi.sv
../../rtl/pkt/bmt_pkt_pkg.sv
../../rtl/job/bmt_job_pkg.sv
../../rtl/common/bmt_fifo.sv
../../rtl/job/bmt_mem_arb_req.sv
../../rtl/job/bmt_mem_arb.sv
bmt_dma_axi_prop.sv
bmt_mem_arb_prop.sv

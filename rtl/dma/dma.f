rtl/dma/bmt_dma_pkg.sv
rtl/dma/bmt_dma_walk.sv
rtl/dma/bmt_dma_cmd.sv
rtl/dma/bmt_dma_rd.sv
rtl/dma/bmt_dma_wr.sv
rtl/dma/bmt_dma_idpool.sv
rtl/dma/bmt_dma_axi.sv
rtl/dma/bmt_dma.sv

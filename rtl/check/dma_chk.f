rtl/check/bmt_dma_chk.sv

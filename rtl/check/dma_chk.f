rtl/check/bmt_dma_chk.sv
rtl/check/bmt_dma_id_chk.sv
rtl/check/bmt_mem_id_chk.sv
rtl/check/bmt_dma_id_bind.sv

rtl/mem/bmt_ldm.sv

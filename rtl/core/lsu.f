rtl/core/bmt_lsu.sv

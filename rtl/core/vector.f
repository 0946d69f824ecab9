rtl/core/bmt_vrf.sv
rtl/core/bmt_valu.sv

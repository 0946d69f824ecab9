rtl/core/bmt_valu_pkg.sv
rtl/core/bmt_vrf_bank.sv
rtl/core/bmt_vrf.sv
rtl/core/bmt_valu_arith.sv
rtl/core/bmt_valu_compress.sv
rtl/core/bmt_valu_permute.sv
rtl/core/bmt_valu_xbar.sv
rtl/core/bmt_valu.sv

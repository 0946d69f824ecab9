rtl/check/bmt_vrf_chk.sv
rtl/check/bmt_valu_chk.sv
rtl/check/bmt_vector_chk.sv

rtl/mem/bmt_ldm_pkg.sv
rtl/mem/bmt_ldm_decode.sv
rtl/mem/bmt_ldm_window.sv
rtl/mem/bmt_ldm_issue.sv
rtl/mem/bmt_ldm_return.sv
rtl/mem/bmt_ldm.sv

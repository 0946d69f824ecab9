[tasks]
window
window_cover

[options]
window: mode prove
window: depth 2
window_cover: mode cover
window_cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --unroll-limit=1000000 --top bmt_ldm_window_prop bmt_pkg.sv bmt_ldm_pkg.sv bmt_ldm_window.sv bmt_ldm_window_prop.sv
prep -top bmt_ldm_window_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/mem/bmt_ldm_pkg.sv
../../rtl/mem/bmt_ldm_window.sv
bmt_ldm_window_prop.sv

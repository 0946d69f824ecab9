[tasks]
window
window_a6
window_cover
insert
insert_cover

[options]
window: mode prove
window: depth 4
window_a6: mode prove
window_a6: depth 4
window_cover: mode cover
window_cover: depth 16
insert: mode prove
insert: depth 4
insert_cover: mode cover
insert_cover: depth 32
timeout 600

[engines]
smtbmc bitwuzla

[script]
window: read_slang -DFORMAL --top bmt_ldm_window_prop bmt_pkg.sv bmt_ldm_pkg.sv bmt_ldm_window.sv bmt_ldm_issue.sv bmt_ldm_window_prop.sv
window_cover: read_slang -DFORMAL --top bmt_ldm_window_prop bmt_pkg.sv bmt_ldm_pkg.sv bmt_ldm_window.sv bmt_ldm_issue.sv bmt_ldm_window_prop.sv
window_a6: read_slang -DFORMAL -G NUM_SUBBANKS=2 -G NUM_ACCESSES=6 --top bmt_ldm_window_prop bmt_pkg.sv bmt_ldm_pkg.sv bmt_ldm_window.sv bmt_ldm_issue.sv bmt_ldm_window_prop.sv
insert: read_slang -DFORMAL -G NUM_SUBBANKS=2 -G FIELD_INSERTS=1 --top bmt_ldm_window_prop bmt_pkg.sv bmt_ldm_pkg.sv bmt_ldm_window.sv bmt_ldm_issue.sv bmt_ldm_window_prop.sv
insert_cover: read_slang -DFORMAL -G NUM_SUBBANKS=2 -G FIELD_INSERTS=1 --top bmt_ldm_window_prop bmt_pkg.sv bmt_ldm_pkg.sv bmt_ldm_window.sv bmt_ldm_issue.sv bmt_ldm_window_prop.sv
prep -top bmt_ldm_window_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/mem/bmt_ldm_pkg.sv
../../rtl/mem/bmt_ldm_window.sv
../../rtl/mem/bmt_ldm_issue.sv
bmt_ldm_window_prop.sv

[tasks]
deg4_lanes2
deg3_lanes4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
deg4_lanes2: read_slang -G HALF_W=4 -G NUM_LANES=2 --top bmt_ccu_fold_prop bmt_ccu_clmul.sv bmt_ccu_fold.sv bmt_ccu_fold_prop.sv
deg3_lanes4: read_slang -G HALF_W=3 -G NUM_LANES=4 --top bmt_ccu_fold_prop bmt_ccu_clmul.sv bmt_ccu_fold.sv bmt_ccu_fold_prop.sv
prep -top bmt_ccu_fold_prop

[files]
../../rtl/ccu/bmt_ccu_clmul.sv
../../rtl/ccu/bmt_ccu_fold.sv
bmt_ccu_fold_prop.sv

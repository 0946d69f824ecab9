[tasks]
stack
vrf
valu

[options]
stack: mode bmc
stack: depth 20
vrf: mode prove
vrf: depth 4
valu: mode prove
valu: depth 6

[engines]
smtbmc bitwuzla

[script]
stack: read_slang -DFORMAL --top bmt_lane_stack_prop bmt_pkg.sv bmt_pipe_pkg.sv bmt_lane_ctrl.sv bmt_lane_stack_prop.sv
vrf: read_slang -DFORMAL --top bmt_lane_vrf_prop bmt_pkg.sv bmt_vrf_bank.sv bmt_lane_vrf_prop.sv
valu: read_slang -DFORMAL --unroll-limit=1000000 --top bmt_lane_valu_prop bmt_pkg.sv bmt_valu_pkg.sv bmt_valu_arith.sv bmt_valu_compress.sv bmt_valu_permute.sv bmt_valu_xbar.sv bmt_valu.sv bmt_lane_valu_prop.sv
stack: prep -top bmt_lane_stack_prop
vrf: prep -top bmt_lane_vrf_prop
valu: prep -top bmt_lane_valu_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/core/bmt_pipe_pkg.sv
../../rtl/core/bmt_lane_ctrl.sv
../../rtl/core/bmt_vrf_bank.sv
../../rtl/core/bmt_valu_pkg.sv
../../rtl/core/bmt_valu_arith.sv
../../rtl/core/bmt_valu_compress.sv
../../rtl/core/bmt_valu_permute.sv
../../rtl/core/bmt_valu_xbar.sv
../../rtl/core/bmt_valu.sv
bmt_lane_stack_prop.sv
bmt_lane_vrf_prop.sv
bmt_lane_valu_prop.sv

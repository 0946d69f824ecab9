[tasks]
n1_b3
n4_b2
n4_b2_live
n4_cover

[options]
n1_b3: mode bmc
n1_b3: depth 12
n4_b2: mode bmc
n4_b2: depth 11
n4_b2_live: mode bmc
n4_b2_live: depth 11
n4_cover: mode cover
n4_cover: depth 24

[engines]
n1_b3: abc bmc3
n4_b2: abc bmc3
n4_b2_live: abc bmc3
n4_cover: smtbmc yices

[script]
n1_b3: read_slang -DFORMAL -G DMEM_BYTES=4096 -G MAX_BEATS=3 -G MAX_COUNT=1 --top bmt_ccu_reader_prop bmt_pkg.sv bmt_ccu_pkg.sv bmt_rob_ram.sv bmt_ram_1r1w.sv bmt_ccu_cmdq.sv bmt_ccu_reader.sv bmt_ccu_reader_prop.sv
n4_b2: read_slang -DFORMAL -G DMEM_BYTES=4096 -G MAX_BEATS=2 -G MAX_COUNT=4 --top bmt_ccu_reader_prop bmt_pkg.sv bmt_ccu_pkg.sv bmt_rob_ram.sv bmt_ram_1r1w.sv bmt_ccu_cmdq.sv bmt_ccu_reader.sv bmt_ccu_reader_prop.sv
n4_b2_live: read_slang -DFORMAL -G DMEM_BYTES=4096 -G MAX_BEATS=2 -G MAX_COUNT=4 -G RSP_MAX=4 -G LIVE_BOUND=3 --top bmt_ccu_reader_prop bmt_pkg.sv bmt_ccu_pkg.sv bmt_rob_ram.sv bmt_ram_1r1w.sv bmt_ccu_cmdq.sv bmt_ccu_reader.sv bmt_ccu_reader_prop.sv
n4_cover: read_slang -DFORMAL -G DMEM_BYTES=4096 -G MAX_BEATS=2 -G MAX_COUNT=4 --top bmt_ccu_reader_prop bmt_pkg.sv bmt_ccu_pkg.sv bmt_rob_ram.sv bmt_ram_1r1w.sv bmt_ccu_cmdq.sv bmt_ccu_reader.sv bmt_ccu_reader_prop.sv
prep -top bmt_ccu_reader_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/ccu/bmt_ccu_pkg.sv
../../rtl/common/bmt_rob_ram.sv
../../rtl/mem/bmt_ram_1r1w.sv
../../rtl/ccu/bmt_ccu_cmdq.sv
../../rtl/ccu/bmt_ccu_reader.sv
bmt_ccu_reader_prop.sv

[tasks]
crc_b3
crc_b3_live
crc_cover

[options]
crc_b3: mode bmc
crc_b3: depth 12
crc_b3_live: mode bmc
crc_b3_live: depth 12
crc_cover: mode cover
crc_cover: depth 24

[engines]
crc_b3: abc bmc3
crc_b3_live: abc bmc3
crc_cover: smtbmc yices

[script]
crc_b3: read_slang -DFORMAL -G DMEM_BYTES=4096 -G MAX_BEATS=3 -G MAX_COUNT=1 --top bmt_ccu_reader_prop bmt_pkg.sv bmt_ccu_pkg.sv bmt_rob_ram.sv bmt_ram_1r1w.sv bmt_ccu_cmdq.sv bmt_ccu_reader.sv bmt_ccu_reader_prop.sv
crc_b3_live: read_slang -DFORMAL -G DMEM_BYTES=4096 -G MAX_BEATS=3 -G MAX_COUNT=1 -G RSP_MAX=4 -G LIVE_BOUND=3 --top bmt_ccu_reader_prop bmt_pkg.sv bmt_ccu_pkg.sv bmt_rob_ram.sv bmt_ram_1r1w.sv bmt_ccu_cmdq.sv bmt_ccu_reader.sv bmt_ccu_reader_prop.sv
crc_cover: read_slang -DFORMAL -G DMEM_BYTES=4096 -G MAX_BEATS=3 -G MAX_COUNT=1 --top bmt_ccu_reader_prop bmt_pkg.sv bmt_ccu_pkg.sv bmt_rob_ram.sv bmt_ram_1r1w.sv bmt_ccu_cmdq.sv bmt_ccu_reader.sv bmt_ccu_reader_prop.sv
prep -top bmt_ccu_reader_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/ccu/bmt_ccu_pkg.sv
../../rtl/common/bmt_rob_ram.sv
../../rtl/mem/bmt_ram_1r1w.sv
../../rtl/ccu/bmt_ccu_cmdq.sv
../../rtl/ccu/bmt_ccu_reader.sv
bmt_ccu_reader_prop.sv

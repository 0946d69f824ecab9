[tasks]
release
release_cover

[options]
release: mode bmc
release: depth 12
release_cover: mode cover
release_cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bmt_pkt_release_prop bmt_pkg.sv bmt_pkt_pkg.sv bmt_pkt_egr_rd.sv bmt_pkt_release_prop.sv
prep -top bmt_pkt_release_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/pkt/bmt_pkt_pkg.sv
../../rtl/pkt/bmt_pkt_egr_rd.sv
bmt_pkt_release_prop.sv

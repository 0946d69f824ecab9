[tasks]
slots
fifo_d4
fifo_d2
fifo_ram_d4
fifo_ram_d2

[options]
mode prove

[engines]
abc pdr

[script]
slots: read_slang -DFORMAL --top bmt_job_slots_prop bmt_pkg.sv bmt_pkt_pkg.sv bmt_job_pkg.sv bmt_job_slots.sv bmt_job_slots_prop.sv
fifo_d4: read_slang -DFORMAL -G WIDTH=4 -G DEPTH=4 --top bmt_fifo_prop bmt_fifo.sv bmt_fifo_prop.sv
fifo_d2: read_slang -DFORMAL -G WIDTH=3 -G DEPTH=2 --top bmt_fifo_prop bmt_fifo.sv bmt_fifo_prop.sv
fifo_ram_d4: read_slang -DFORMAL -G WIDTH=4 -G DEPTH=4 -G RAM=1 --top bmt_fifo_prop bmt_ram_1r1w.sv bmt_fifo_ram.sv bmt_fifo_prop.sv
fifo_ram_d2: read_slang -DFORMAL -G WIDTH=3 -G DEPTH=2 -G RAM=1 --top bmt_fifo_prop bmt_ram_1r1w.sv bmt_fifo_ram.sv bmt_fifo_prop.sv
slots: prep -top bmt_job_slots_prop
fifo_d4: prep -top bmt_fifo_prop
fifo_d2: prep -top bmt_fifo_prop
fifo_ram_d4: prep -top bmt_fifo_prop
fifo_ram_d2: prep -top bmt_fifo_prop

[files]
../../rtl/common/bmt_pkg.sv
../../rtl/pkt/bmt_pkt_pkg.sv
../../rtl/job/bmt_job_pkg.sv
../../rtl/job/bmt_job_slots.sv
../../rtl/common/bmt_fifo.sv
../../rtl/mem/bmt_ram_1r1w.sv
../../rtl/common/bmt_fifo_ram.sv
bmt_job_slots_prop.sv
bmt_fifo_prop.sv

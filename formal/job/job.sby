[tasks]
slots
release_queue_d8
release_queue
wlen
fifo_d4
fifo_d2
fifo_ram_d4
fifo_ram_d2

[options]
mode prove
release_queue: depth 1
release_queue_d8: depth 1
wlen: depth 1

[engines]
slots: abc pdr
wlen: smtbmc bitwuzla
fifo_d4: abc pdr
fifo_d2: abc pdr
fifo_ram_d4: abc pdr
fifo_ram_d2: abc pdr
release_queue: smtbmc bitwuzla
release_queue_d8: smtbmc bitwuzla

[script]
slots: read_slang -DFORMAL --top bmt_job_slots_prop bmt_pkg.sv bmt_pkt_pkg.sv bmt_job_pkg.sv bmt_job_slots.sv bmt_job_slots_prop.sv
release_queue_d8: read_slang -DFORMAL -G ORDER_DEPTH=8 -G REL_DEPTH=8 --top bmt_job_order_prop bmt_pkg.sv bmt_pkt_pkg.sv bmt_job_pkg.sv bmt_fifo.sv bmt_job_order.sv bmt_job_order_prop.sv
release_queue: read_slang -DFORMAL --top bmt_job_order_prop bmt_pkg.sv bmt_pkt_pkg.sv bmt_job_pkg.sv bmt_fifo.sv bmt_job_order.sv bmt_job_order_prop.sv
wlen: read_slang -DFORMAL --top bmt_job_wlen_prop bmt_pkg.sv bmt_pkt_pkg.sv bmt_job_pkg.sv bmt_fifo.sv bmt_ram_1r1w.sv bmt_fifo_ram.sv bmt_axi_drain.sv bmt_job_result.sv bmt_job_wlen_prop.sv
fifo_d4: read_slang -DFORMAL -G WIDTH=4 -G DEPTH=4 --top bmt_fifo_prop bmt_fifo.sv bmt_fifo_prop.sv
fifo_d2: read_slang -DFORMAL -G WIDTH=3 -G DEPTH=2 --top bmt_fifo_prop bmt_fifo.sv bmt_fifo_prop.sv
fifo_ram_d4: read_slang -DFORMAL -G WIDTH=4 -G DEPTH=4 -G RAM=1 --top bmt_fifo_prop bmt_ram_1r1w.sv bmt_fifo_ram.sv bmt_fifo_prop.sv
fifo_ram_d2: read_slang -DFORMAL -G WIDTH=3 -G DEPTH=2 -G RAM=1 --top bmt_fifo_prop bmt_ram_1r1w.sv bmt_fifo_ram.sv bmt_fifo_prop.sv
slots: prep -top bmt_job_slots_prop
release_queue: prep -top bmt_job_order_prop
release_queue_d8: prep -top bmt_job_order_prop
wlen: prep -top bmt_job_wlen_prop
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
../../rtl/job/bmt_job_order.sv
../../rtl/job/bmt_job_result.sv
../../rtl/common/bmt_axi_drain.sv
bmt_job_slots_prop.sv
bmt_job_order_prop.sv
bmt_job_wlen_prop.sv
bmt_fifo_prop.sv

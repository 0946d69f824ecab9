rtl/job/bmt_job_pkg.sv
rtl/job/bmt_job_regs.sv
rtl/job/bmt_job_fetch.sv
rtl/job/bmt_job_feed.sv
rtl/job/bmt_job_slots.sv
rtl/job/bmt_job_order.sv
rtl/job/bmt_job_result.sv
rtl/job/bmt_job_dma.sv
rtl/job/bmt_mem_arb_req.sv
rtl/job/bmt_mem_arb.sv

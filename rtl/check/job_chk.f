rtl/check/bmt_job_chk.sv
rtl/check/bmt_job_bind.sv
rtl/check/bmt_arb_chk.sv
rtl/check/bmt_arb_bind.sv
rtl/check/bmt_mem_arb_id_bind.sv
rtl/check/bmt_job_slots_chk.sv
rtl/check/bmt_job_slots_bind.sv
rtl/check/bmt_fifo_ram_bind.sv

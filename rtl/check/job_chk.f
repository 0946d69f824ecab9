rtl/check/bmt_job_chk.sv
rtl/check/bmt_job_bind.sv

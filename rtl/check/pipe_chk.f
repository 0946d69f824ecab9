rtl/check/bmt_pipe_chk.sv

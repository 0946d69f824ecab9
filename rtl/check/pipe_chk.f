rtl/check/bmt_pipe_chk.sv
rtl/check/bmt_tag_chk.sv

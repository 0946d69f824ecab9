rtl/core/bmt_pipe.sv

rtl/check/bmt_rob_ram_chk.sv
rtl/check/bmt_rob_ram_bind.sv

rtl/check/bmt_lane_chk.sv
rtl/check/bmt_lane_write_chk.sv
rtl/check/bmt_lane_bank_chk.sv

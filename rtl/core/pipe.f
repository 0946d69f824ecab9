rtl/core/bmt_pipe_pkg.sv
rtl/core/bmt_decode.sv
rtl/core/bmt_scoreboard.sv
rtl/core/bmt_scalar.sv
rtl/core/bmt_lane_ctrl.sv
rtl/core/bmt_loop_ctrl.sv
rtl/core/bmt_fetch.sv
rtl/core/bmt_issue_commit.sv
rtl/core/bmt_issue.sv
rtl/core/bmt_pipe_run.sv
rtl/core/bmt_debug.sv
rtl/core/bmt_pipe.sv
rtl/core/bmt_age_guard.sv

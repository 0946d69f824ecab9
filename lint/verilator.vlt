`verilator_config

// The last synchronizer stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/bmt_rst_sync.sv"

// Trace outputs of the pipeline are read by the testbench probe only
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bmt_core.sv" -match "*Signal is not used: 'pipe_trace_*"

// Package constants serve both builds and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/bmt_pkg.sv"

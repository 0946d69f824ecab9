`verilator_config

// The last synchronizer stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/bmt_rst_sync.sv"

// Memory master responses wait for the table DMA, which is not built in this release
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bmt_core.sv" -match "*Signal is not used: 'mem_*"

// Trace outputs of the pipeline are read by the testbench probe only
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bmt_core.sv" -match "*Signal is not used: 'pipe_trace_*"

// Stream ports and periphery hooks wait for the packet port and the job DMA, which are not built in this release
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bmt_dsp_inline.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/top/bmt_dsp_inline.sv" -match "*'RING_BYTES'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bmt_dsp_lookaside.sv"

// Package constants serve both builds and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/bmt_pkg.sv"

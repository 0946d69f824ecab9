# Job DMA unit testbench

JOB_BUILD := $(BUILD_DIR)/job
JOB_TB := dv/unit/job/tb_job.cpp
# The bench top joins the job DMA and the table DMA's memory port in the arbiter
JOB_TOP := dv/unit/job/bmt_job_unit.sv
JOB_LISTS := rtl/common/common.f rtl/host/host.f rtl/pkt/pkt.f rtl/dma/dma.f rtl/job/job.f rtl/check/pkt_chk.f \
             rtl/check/dma_chk.f rtl/check/job_chk.f
JOB_SOURCES := $(foreach list,$(JOB_LISTS),$(call flat_list,$(list))) $(JOB_TOP)
JOB_TESTS ?= all
JOB_MACRO_TESTS ?= job_basic job_stress job_rate_128 job_rate_1500 job_core_reset job_drop_random
JOB_ALONE_TESTS ?= job_basic job_rate_128 job_rate_1500
# The run-once initialisation code compiles without optimisation, as in the top-level testbench
JOB_VFLAGS = --cc --exe --build $(SIM_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module bmt_job_unit -GDMEM_BYTES=65536 \
  -CFLAGS "-std=c++17 -DJOB_DMEM_BYTES=65536 -I$(abspath include)" \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -LDFLAGS -lz

.PHONY: test-job

# Random initial state and assertions on, at the layout size
$(JOB_BUILD)/Vbmt_job_unit: $(JOB_SOURCES) $(JOB_LISTS) $(JOB_TB) dv/unit/bmt_wide_bits.h include/bmt_regs.h dv/unit/job/job.mk
	@echo "test-job: building the unit simulation, 64 KB data memory"
	@mkdir -p $(JOB_BUILD)
	verilator $(JOB_VFLAGS) -Mdir $(JOB_BUILD) $(foreach list,$(JOB_LISTS),-f $(list)) $(JOB_TOP) $(abspath $(JOB_TB)) \
	  > $(JOB_BUILD)/build.log 2>&1 || { tail -30 $(JOB_BUILD)/build.log; exit 1; }

# The same with the buffers in the register file models
$(JOB_BUILD)/macros/Vbmt_job_unit: $(JOB_SOURCES) $(JOB_LISTS) rtl/mem/macros.f $(call flat_list,rtl/mem/macros.f) $(JOB_TB) dv/unit/bmt_wide_bits.h include/bmt_regs.h dv/unit/job/job.mk
	@echo "test-job: building the unit simulation with the register file models"
	@mkdir -p $(JOB_BUILD)/macros
	verilator $(JOB_VFLAGS) -DBMT_ASAP7 -Mdir $(JOB_BUILD)/macros -f rtl/mem/macros.f \
	  $(foreach list,$(JOB_LISTS),-f $(list)) $(JOB_TOP) $(abspath $(JOB_TB)) > $(JOB_BUILD)/macros.log 2>&1 || \
	  { tail -30 $(JOB_BUILD)/macros.log; exit 1; }

# The job DMA without the arbiter, for the rates of the job DMA alone
$(JOB_BUILD)/alone/Vbmt_job_unit: $(JOB_SOURCES) $(JOB_LISTS) $(JOB_TB) dv/unit/bmt_wide_bits.h include/bmt_regs.h dv/unit/job/job.mk
	@echo "test-job: building the unit simulation without the arbiter"
	@mkdir -p $(JOB_BUILD)/alone
	verilator $(JOB_VFLAGS) -GARBITER=0 -Mdir $(JOB_BUILD)/alone $(foreach list,$(JOB_LISTS),-f $(list)) $(JOB_TOP) \
	  $(abspath $(JOB_TB)) > $(JOB_BUILD)/alone.log 2>&1 || { tail -30 $(JOB_BUILD)/alone.log; exit 1; }

test-build: $(JOB_BUILD)/macros/Vbmt_job_unit $(JOB_BUILD)/alone/Vbmt_job_unit

# Build one at a time. The other two builds sit inside the folder of the
# first, and two mutant rows whose three builds ran side by side under make -j2
# failed on a missing precompiled header in the register file build, for a
# cause that was not found.
$(JOB_BUILD)/macros/Vbmt_job_unit: | $(JOB_BUILD)/Vbmt_job_unit
$(JOB_BUILD)/alone/Vbmt_job_unit: | $(JOB_BUILD)/macros/Vbmt_job_unit

# A failed test that dv/known_issues.txt lists does not fail the target
test-job: $(JOB_BUILD)/Vbmt_job_unit $(JOB_BUILD)/macros/Vbmt_job_unit $(JOB_BUILD)/alone/Vbmt_job_unit
	@echo "test-job: running $<"
	python3 dv/run_known.py -- $< $(JOB_TESTS)
	@echo "test-job: running the register file build"
	python3 dv/run_known.py -- $(JOB_BUILD)/macros/Vbmt_job_unit +macros $(JOB_MACRO_TESTS)
	@echo "test-job: running the build without the arbiter"
	python3 dv/run_known.py -- $(JOB_BUILD)/alone/Vbmt_job_unit +alone $(JOB_ALONE_TESTS)

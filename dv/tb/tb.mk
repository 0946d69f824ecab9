# Top-level testbench and tests

TB_DIR := dv/tb
TB_BUILD := $(BUILD_DIR)/tb
TB_OBJ := $(TB_BUILD)/obj
TB_BIN := $(TB_OBJ)/bmt_tb
TB_SEED ?= 7
TB_JOBS ?= $(JOBS)
TB_BUILD_JOBS ?= 4

# The job DMA's checker list binds into units of the lookaside build only
TB_LOOKASIDE_ONLY_CHECKS := rtl/check/job_chk.f
TB_CHECK_LISTS := $(filter-out $(TB_LOOKASIDE_ONLY_CHECKS),$(wildcard rtl/check/*_chk.f))
TB_RTL := $(call flat_list,rtl/bmt_inline.f) $(foreach list,$(TB_CHECK_LISTS),$(call flat_list,$(list)))
TB_SV := $(TB_DIR)/bmt_trace_probe.sv $(TB_DIR)/bmt_trace_bind.sv

# Line, branch and cover point counts ride on the test build, so that one run
# of the lists serves both. COVERAGE=0 builds without them.
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_PROBES := $(addprefix dv/coverage/,bmt_cover_event.sv bmt_cover_queue.sv bmt_cover_reset.sv \
                   bmt_cover_gather.sv bmt_cover_stream.sv bmt_cover_ports.sv bmt_cover_bind.sv)
# Coverage counters split the byte arrays of the CRC unit's input stage, and
# Verilator then takes them for a combinational loop, which the plain build
# and make lint do not report; the warning is turned off in this build only.
TB_COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user -Wno-UNOPTFLAT)
TB_COV_SV := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_PROBES) dv/coverage/bmt_cover_inline_bind.sv)
TB_LA_COV_SV := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_PROBES) dv/coverage/bmt_cover_job.sv \
                dv/coverage/bmt_cover_lookaside_bind.sv)
ifeq ($(COVERAGE),1)
export BMT_COVERAGE_DIR := $(abspath $(COVERAGE_DIR))
endif
TB_CPP := bmt_tb_main.cpp bmt_testbench.cpp bmt_scenarios.cpp bmt_lockstep.cpp \
          bmt_host_driver.cpp bmt_mem_slave.cpp bmt_trace_dpi.cpp bmt_sim_adapter.cpp \
          bmt_dma_host.cpp bmt_stream_peers.cpp bmt_pkt_scenarios.cpp bmt_fwd_scenarios.cpp \
          bmt_job_scenarios.cpp bmt_job_beats.cpp
TB_CPP += bmt_job_host.cpp bmt_job_traffic.cpp bmt_reset_scenarios.cpp bmt_queue_scenarios.cpp
TB_HDRS := $(wildcard $(TB_DIR)/*.h)

# Random initial state comes from the seed given to the simulator at run time.
# The run-once initialisation code is compiled without optimisation, because
# it is large and compiles slowly; four compile jobs keep the memory in bounds.
# Small output files and functions spread the compile evenly over the jobs.
# Every output file is compiled on its own (--output-groups 0). Verilator
# otherwise joins them into as many files as there are compile jobs, so that a
# one-line change of the RTL recompiles half the model and the compiler cache
# misses whenever the job count differs.
TB_OPT ?= -O1
TB_SPLIT ?= 5000
TB_VFLAGS := --cc --exe --build -j $(TB_BUILD_JOBS) --assert --x-assign unique --x-initial unique \
             --top-module bmt_dsp_inline --Mdir $(TB_OBJ) -o bmt_tb \
             --output-split $(TB_SPLIT) --output-split-cfuncs $(TB_SPLIT) --output-groups 0 \
             -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TB_OPT)" \
             -CFLAGS "-std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath $(MODEL_DIR))" -LDFLAGS -lz

.PHONY: test-top tb-build coverage-dirs

# Memory slave self-tests, run ahead of the top-level tests
TB_SLAVE_TEST := $(TB_BUILD)/test_mem_slave
$(TB_SLAVE_TEST): $(TB_DIR)/test_mem_slave.cpp $(TB_DIR)/bmt_mem_slave.cpp $(TB_HDRS)
	@mkdir -p $(TB_BUILD)
	g++ -std=c++17 -O1 -Wall -Wextra -I$(TB_DIR) -o $@ $(TB_DIR)/test_mem_slave.cpp $(TB_DIR)/bmt_mem_slave.cpp

# A change of COVERAGE rebuilds both testbenches
$(BUILD_DIR)/%.flag:
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage-*.flag
	@touch $@

$(TB_BIN): $(TB_RTL) $(TB_SV) $(TB_COV_SV) $(TB_BUILD)/coverage-$(COVERAGE).flag
$(TB_BIN): $(addprefix $(TB_DIR)/,$(TB_CPP)) $(TB_HDRS) $(MODEL_SRCS) $(TB_CHECK_LISTS) rtl/bmt_inline.f
	@mkdir -p $(TB_OBJ)
	@echo "test-top: building the testbench$(if $(TB_COV_FLAGS), with coverage)"
	verilator $(TB_VFLAGS) $(TB_COV_FLAGS) -f rtl/bmt_inline.f $(addprefix -f ,$(TB_CHECK_LISTS)) $(TB_SV) $(TB_COV_SV) \
	  $(abspath $(addprefix $(TB_DIR)/,$(TB_CPP))) $(abspath $(MODEL_SRCS)) > $(TB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build.log; exit 1; }

tb-build: $(TB_BIN)

# Folders that the coverage runs of each build write into
coverage-dirs:
	@mkdir -p $(COVERAGE_DIR)/inline/runs $(COVERAGE_DIR)/lookaside/runs

test-top: $(TB_BIN) $(TB_SLAVE_TEST) | coverage-dirs
	$(TB_SLAVE_TEST)
	python3 $(TB_DIR)/run_top.py --bin $(TB_BIN) --list dv/tests/test_list.txt --build $(TB_BUILD) \
	  --jobs $(TB_JOBS) --seed $(TB_SEED)

# Lookaside build of the same testbench, in its own object folder
TB_LA_BUILD := $(BUILD_DIR)/tb-lookaside
TB_LA_OBJ := $(TB_LA_BUILD)/obj
TB_LA_BIN := $(TB_LA_OBJ)/bmt_tb
TB_LA_LIST ?= dv/tests/test_list.txt dv/tests/lookaside_list.txt
TB_LA_CHECK_LISTS := $(wildcard rtl/check/*_chk.f)
TB_LA_SV := $(TB_DIR)/bmt_job_probe.sv $(TB_DIR)/bmt_job_probe_bind.sv
TB_LA_RTL := $(call flat_list,rtl/bmt_lookaside.f) $(foreach list,$(TB_LA_CHECK_LISTS),$(call flat_list,$(list)))
TB_LA_VFLAGS := $(subst bmt_dsp_inline,bmt_dsp_lookaside,$(subst $(TB_OBJ),$(TB_LA_OBJ),$(TB_VFLAGS))) \
                -CFLAGS -DBMT_LOOKASIDE

.PHONY: test-top-lookaside tb-build-lookaside

$(TB_LA_BIN): $(TB_LA_RTL) $(TB_SV) $(TB_LA_SV) $(TB_LA_COV_SV) $(TB_LA_BUILD)/coverage-$(COVERAGE).flag
$(TB_LA_BIN): $(addprefix $(TB_DIR)/,$(TB_CPP)) $(TB_HDRS) $(MODEL_SRCS) $(TB_LA_CHECK_LISTS) rtl/bmt_lookaside.f
	@mkdir -p $(TB_LA_OBJ)
	@echo "test-top-lookaside: building the testbench on the lookaside build$(if $(TB_COV_FLAGS), with coverage)"
	verilator $(TB_LA_VFLAGS) $(TB_COV_FLAGS) -f rtl/bmt_lookaside.f $(addprefix -f ,$(TB_LA_CHECK_LISTS)) $(TB_SV) \
	  $(TB_LA_SV) $(TB_LA_COV_SV) \
	  $(abspath $(addprefix $(TB_DIR)/,$(TB_CPP))) $(abspath $(MODEL_SRCS)) > $(TB_LA_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_LA_BUILD)/build.log; exit 1; }

tb-build-lookaside: $(TB_LA_BIN)

test-top-lookaside: $(TB_LA_BIN) | coverage-dirs
	python3 $(TB_DIR)/run_top.py --bin $(TB_LA_BIN) --list $(TB_LA_LIST) --build $(TB_LA_BUILD) \
	  --jobs $(TB_JOBS) --seed $(TB_SEED) --prefix la --skip-kind pkt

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
TB_SV := $(TB_DIR)/bmt_tb.vlt $(TB_DIR)/bmt_trace_probe.sv $(TB_DIR)/bmt_trace_bind.sv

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
TB_CPP += bmt_window_scenarios.cpp
TB_HDRS := $(wildcard $(TB_DIR)/*.h)

# Random initial state comes from the seed given to the simulator at run time.
# The run-once initialisation code is compiled without optimisation, because
# it is large and compiles slowly. Under make -j the testbench compiles in the
# job slots of that make; alone it takes TB_BUILD_JOBS, four of which keep the
# memory in bounds.
# Small output files and functions spread the compile evenly over the jobs.
# Every output file is compiled on its own (--output-groups 0). Verilator
# otherwise joins them into as many files as there are compile jobs, so that a
# one-line change of the RTL recompiles half the model and the compiler cache
# misses whenever the job count differs.
TB_OPT ?= -O1
TB_SIM_JOBS := $(if $(filter -j%,$(MAKEFLAGS)),,-j $(TB_BUILD_JOBS))
TB_SPLIT ?= 5000
TB_VFLAGS := --cc --exe --build $(TB_SIM_JOBS) --assert --x-assign unique --x-initial unique \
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

# A change of COVERAGE rebuilds both testbenches. Each build leaves a flag of
# its setting, and a testbench without the flag of the present setting is made
# again. The flag has no rule of its own, because make -j would then start the
# testbench only after every other build of test-build.
tb_stale = $(if $(wildcard $(1)/coverage-$(COVERAGE).flag),,tb-stale)
tb_flag = rm -f $(1)/coverage-*.flag && touch $(1)/coverage-$(COVERAGE).flag

.PHONY: tb-stale
tb-stale:

$(TB_BIN): $(TB_RTL) $(TB_SV) $(TB_COV_SV) $(call tb_stale,$(TB_BUILD))
$(TB_BIN): $(addprefix $(TB_DIR)/,$(TB_CPP)) $(TB_HDRS) $(MODEL_SRCS) $(TB_CHECK_LISTS) rtl/bmt_inline.f
	@mkdir -p $(TB_OBJ)
	@$(call tb_flag,$(TB_BUILD))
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

$(TB_LA_BIN): $(TB_LA_RTL) $(TB_SV) $(TB_LA_SV) $(TB_LA_COV_SV) $(call tb_stale,$(TB_LA_BUILD))
$(TB_LA_BIN): $(addprefix $(TB_DIR)/,$(TB_CPP)) $(TB_HDRS) $(MODEL_SRCS) $(TB_LA_CHECK_LISTS) rtl/bmt_lookaside.f
	@mkdir -p $(TB_LA_OBJ)
	@$(call tb_flag,$(TB_LA_BUILD))
	@echo "test-top-lookaside: building the testbench on the lookaside build$(if $(TB_COV_FLAGS), with coverage)"
	verilator $(TB_LA_VFLAGS) $(TB_COV_FLAGS) -f rtl/bmt_lookaside.f $(addprefix -f ,$(TB_LA_CHECK_LISTS)) $(TB_SV) \
	  $(TB_LA_SV) $(TB_LA_COV_SV) \
	  $(abspath $(addprefix $(TB_DIR)/,$(TB_CPP))) $(abspath $(MODEL_SRCS)) > $(TB_LA_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_LA_BUILD)/build.log; exit 1; }

tb-build-lookaside: $(TB_LA_BIN)

test-top-lookaside: $(TB_LA_BIN) | coverage-dirs
	python3 $(TB_DIR)/run_top.py --bin $(TB_LA_BIN) --list $(TB_LA_LIST) --build $(TB_LA_BUILD) \
	  --jobs $(TB_JOBS) --seed $(TB_SEED) --prefix la --skip-kind pkt

# Top-level testbench on the PDK macro models, at the default memory size. The
# models drive unknown data except in the cycle after a read, so these runs
# check every RAM wrapper's hold path under the random initial state that the
# run's seed gives. No coverage is counted in these builds.
TB_MACROS_LIST := rtl/mem/macros.f
TB_MACROS_RTL := $(TB_MACROS_LIST) $(call flat_list,$(TB_MACROS_LIST))
TB_MACROS_BUILD := $(BUILD_DIR)/tb-macros
TB_MACROS_OBJ := $(TB_MACROS_BUILD)/obj
TB_MACROS_BIN := $(TB_MACROS_OBJ)/bmt_tb
TB_MACROS_VFLAGS := $(subst $(TB_OBJ),$(TB_MACROS_OBJ),$(TB_VFLAGS)) -DBMT_ASAP7
TB_LA_MACROS_BUILD := $(BUILD_DIR)/tb-lookaside-macros
TB_LA_MACROS_OBJ := $(TB_LA_MACROS_BUILD)/obj
TB_LA_MACROS_BIN := $(TB_LA_MACROS_OBJ)/bmt_tb
TB_LA_MACROS_VFLAGS := $(subst $(TB_LA_OBJ),$(TB_LA_MACROS_OBJ),$(TB_LA_VFLAGS)) -DBMT_ASAP7

# Tests that reach every RAM: program load and fetch, data memory blocks and
# lanes, CRC, DMA both ways, forwarding with tx pushes, parse and the queue
# stress tests; the lookaside set adds the job stream
TB_MACROS_TESTS ?= alu loops branch debug ldst vldst gather field_masks hazards_crc crc crc_sweep cov_crc_rob \
                   random_1 random_crc_7 random_field_12 core_reset block_reset \
                   dma_align dma_table dma_4k dma_rate random_dma_3 random_dma_5 \
                   pkt_tx pkt_tx_full pkt_rxq_full pkt_forward pkt_random_1 pkt_random_2 pkt_cut_through \
                   pkt_ring_edge pkt_dma_drain dma_ring_fill \
                   queue_tx_wrap queue_tx_mixed queue_lsq_vector queue_lsq_ring queue_crc_rob queue_dma_write
TB_MACROS_FWD_TESTS ?= fwd_corpus
TB_MACROS_PARSE_TESTS ?= parse_51 gather_rate
TB_LA_MACROS_TESTS ?= alu loops ldst vldst gather crc cov_crc_rob random_dma_3 dma_table \
                      queue_crc_rob queue_dma_write \
                      job_echo job_crc job_crc_errors job_forward job_dma_both cov_job_results \
                      job_stream_crc job_stream_stray job_stream_resets

# Fail when a named test is in no list, so that a renamed test is not dropped silently
tb_macros_names = for name in $(1); do grep -qE "^$$name[[:space:]]" $(2) \
                  || { echo "$(3): test $$name is in no list"; exit 1; }; done

# Result names get the build's prefix, so that known issues of these builds stay apart
tb_macros_prefix = sed -u -E 's/^(PASS|FAIL) /\1 $(1)./'

.PHONY: test-top-macros test-top-lookaside-macros tb-build-macros tb-build-lookaside-macros

$(TB_MACROS_BIN): $(TB_RTL) $(TB_MACROS_RTL) $(TB_SV) $(addprefix $(TB_DIR)/,$(TB_CPP)) $(TB_HDRS) $(MODEL_SRCS)
$(TB_MACROS_BIN): $(TB_CHECK_LISTS) rtl/bmt_inline.f
	@mkdir -p $(TB_MACROS_OBJ)
	@echo "test-top-macros: building the testbench with the PDK macro models"
	verilator $(TB_MACROS_VFLAGS) -f $(TB_MACROS_LIST) -f rtl/bmt_inline.f $(addprefix -f ,$(TB_CHECK_LISTS)) $(TB_SV) \
	  $(abspath $(addprefix $(TB_DIR)/,$(TB_CPP))) $(abspath $(MODEL_SRCS)) > $(TB_MACROS_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_MACROS_BUILD)/build.log; exit 1; }

$(TB_LA_MACROS_BIN): $(TB_LA_RTL) $(TB_MACROS_RTL) $(TB_SV) $(TB_LA_SV) $(addprefix $(TB_DIR)/,$(TB_CPP)) $(TB_HDRS)
$(TB_LA_MACROS_BIN): $(MODEL_SRCS) $(TB_LA_CHECK_LISTS) rtl/bmt_lookaside.f
	@mkdir -p $(TB_LA_MACROS_OBJ)
	@echo "test-top-lookaside-macros: building the lookaside testbench with the PDK macro models"
	verilator $(TB_LA_MACROS_VFLAGS) -f $(TB_MACROS_LIST) -f rtl/bmt_lookaside.f $(addprefix -f ,$(TB_LA_CHECK_LISTS)) \
	  $(TB_SV) $(TB_LA_SV) $(abspath $(addprefix $(TB_DIR)/,$(TB_CPP))) $(abspath $(MODEL_SRCS)) \
	  > $(TB_LA_MACROS_BUILD)/build.log 2>&1 || { tail -40 $(TB_LA_MACROS_BUILD)/build.log; exit 1; }

tb-build-macros: $(TB_MACROS_BIN)
tb-build-lookaside-macros: $(TB_LA_MACROS_BIN)

# The forwarding and parse includes come after this file, so their runners are
# made from the recipe, where their names are known
test-top-macros: $(TB_MACROS_BIN)
	@$(call tb_macros_names,$(TB_MACROS_TESTS),dv/tests/test_list.txt,test-top-macros)
	@$(call tb_macros_names,$(TB_MACROS_FWD_TESTS),$(FWD_LIST),test-top-macros)
	@$(call tb_macros_names,$(TB_MACROS_PARSE_TESTS),$(PARSE_LIST),test-top-macros)
	$(MAKE) --no-print-directory $(FWD_MODEL) $(MODEL_BUILD)/bmt_run
	python3 $(TB_DIR)/run_top.py --bin $(TB_MACROS_BIN) --list dv/tests/test_list.txt \
	  --build $(TB_MACROS_BUILD) --jobs $(TB_JOBS) --seed $(TB_SEED) --prefix macros --only $(TB_MACROS_TESTS)
	set -o pipefail; python3 dv/tests/fwd/run_fwd.py --model $(FWD_MODEL) --bin $(TB_MACROS_BIN) --list $(FWD_LIST) \
	  --build $(TB_MACROS_BUILD)/fwd --jobs $(TB_JOBS) --only $(TB_MACROS_FWD_TESTS) | $(call tb_macros_prefix,macros)
	set -o pipefail; python3 dv/tests/parse/run_parse.py --bin $(TB_MACROS_BIN) --model $(MODEL_BUILD)/bmt_run \
	  --list $(PARSE_LIST) --build $(TB_MACROS_BUILD)/parse --jobs $(TB_JOBS) --only $(TB_MACROS_PARSE_TESTS) \
	  | $(call tb_macros_prefix,macros)

test-top-lookaside-macros: $(TB_LA_MACROS_BIN)
	@$(call tb_macros_names,$(TB_LA_MACROS_TESTS),$(TB_LA_LIST),test-top-lookaside-macros)
	python3 $(TB_DIR)/run_top.py --bin $(TB_LA_MACROS_BIN) --list $(TB_LA_LIST) --build $(TB_LA_MACROS_BUILD) \
	  --jobs $(TB_JOBS) --seed $(TB_SEED) --prefix la-macros --skip-kind pkt --only $(TB_LA_MACROS_TESTS)

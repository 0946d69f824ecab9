# CRC and checksum unit testbench

CCU_BUILD := $(BUILD_DIR)/ccu
CCU_SOURCES := $(call flat_list,rtl/common/common.f) $(call flat_list,rtl/ccu/ccu.f) \
               $(call flat_list,rtl/check/ccu_chk.f) $(call flat_list,rtl/check/rob_chk.f)
CCU_SIM := $(CCU_BUILD)/obj/Vbmt_ccu
CCU_MACRO_SIM := $(CCU_BUILD)/macros/Vbmt_ccu
# The testbench checks every expected CRC against the reference model's bitwise CRC
CCU_MODEL := dv/model/bmt_model_crc.cpp
CCU_MODEL_HDRS := dv/model/bmt_model.h dv/model/bmt_model_internal.h
CCU_TESTS ?=
# Tests of the build with the reorder buffer in the register file models
CCU_MACRO_LIST := ccu_crc32_zlib ccu_crc32c ccu_crc64_nvme ccu_crc64_normal ccu_random_poly ccu_offsets ccu_long \
                  ccu_short_back_to_back ccu_memory_stalls ccu_queue_full ccu_checksum ccu_vcupd ccu_faults \
                  ccu_lsu_order ccu_ring ccu_latency ccu_rate_512 ccu_rate_1500 ccu_rate_4096 ccu_rate_9216 \
                  ccu_rate_mix ccu_guard_counts ccu_guard_stalls ccu_guard_widths ccu_guard_faults ccu_guard_vcupd \
                  ccu_guard_queue_full ccu_guard_ring ccu_guard_kill ccu_guard_reset ccu_guard_unread ccu_guard_rate_512 \
                  ccu_guard_rate_4096
CCU_MACRO_TESTS ?= $(if $(strip $(CCU_TESTS)),$(filter $(CCU_TESTS),$(CCU_MACRO_LIST)),$(CCU_MACRO_LIST))
CCU_JOBS ?= $(JOBS)
# CCU_SWEEP=0 leaves out the every-length sweep and the guard sweep of every block size, which take most of the
# suite's time
CCU_SWEEP ?= 1

.PHONY: test-ccu

# The sweeps spend most of their time in the unit's model, which runs about a fifth faster at -O2
$(CCU_SIM): $(CCU_SOURCES) dv/unit/ccu/tb_ccu.cpp $(CCU_MODEL) $(CCU_MODEL_HDRS) dv/unit/ccu/ccu.mk
	@echo "test-ccu: building the unit simulation"
	@mkdir -p $(CCU_BUILD)
	verilator --cc --exe --build $(SIM_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module bmt_ccu -Mdir $(CCU_BUILD)/obj -CFLAGS "-O2 -std=c++17 -I$(abspath dv/model)" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	  $(CCU_SOURCES) dv/unit/ccu/tb_ccu.cpp $(CCU_MODEL) > $(CCU_BUILD)/build.log 2>&1 || \
	  { tail -30 $(CCU_BUILD)/build.log; exit 1; }

# The same with the register file models, random initial values and X values
$(CCU_MACRO_SIM): $(CCU_SOURCES) rtl/mem/macros.f $(call flat_list,rtl/mem/macros.f) dv/unit/ccu/tb_ccu.cpp \
                  $(CCU_MODEL) $(CCU_MODEL_HDRS) dv/unit/ccu/ccu.mk
	@echo "test-ccu: building the unit simulation with the register file models"
	@mkdir -p $(CCU_BUILD)
	verilator --cc --exe --build $(SIM_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -DBMT_ASAP7 \
	  --top-module bmt_ccu -Mdir $(CCU_BUILD)/macros -CFLAGS "-O2 -std=c++17 -DCCU_MACROS -I$(abspath dv/model)" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	  -f rtl/mem/macros.f $(CCU_SOURCES) dv/unit/ccu/tb_ccu.cpp $(CCU_MODEL) > $(CCU_BUILD)/macros.log 2>&1 || \
	  { tail -30 $(CCU_BUILD)/macros.log; exit 1; }

test-build: $(CCU_MACRO_SIM)

test-ccu: $(CCU_SIM) $(CCU_MACRO_SIM)
	@echo "test-ccu: CRC context library against the bitwise CRC and catalogue check values"
	python3 dv/asm/bmt_crcctx.py
	@echo "test-ccu: generating stimulus"
	rm -rf $(CCU_BUILD)/tests
	python3 dv/unit/ccu/ccu_gen.py --jobs $(CCU_JOBS) $(if $(filter 0,$(CCU_SWEEP)),--no-sweep) $(CCU_BUILD)/tests
	@echo "test-ccu: running"
	python3 dv/unit/ccu/run_ccu.py --sim $(CCU_SIM) --tests $(CCU_BUILD)/tests --jobs $(CCU_JOBS) $(CCU_TESTS)
	@echo "test-ccu: running the register file build"
	$(if $(strip $(CCU_MACRO_TESTS)),python3 dv/unit/ccu/run_ccu.py --sim $(CCU_MACRO_SIM) \
	  --tests $(CCU_BUILD)/tests --jobs $(CCU_JOBS) --suffix _macros $(CCU_MACRO_TESTS), \
	  @echo "test-ccu: none of the named tests runs on the register file build")

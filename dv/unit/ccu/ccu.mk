# CRC and checksum unit testbench

CCU_BUILD := $(BUILD_DIR)/ccu
CCU_SOURCES := $(call flat_list,rtl/common/common.f) $(call flat_list,rtl/ccu/ccu.f) \
               $(call flat_list,rtl/check/ccu_chk.f)
CCU_SIM := $(CCU_BUILD)/obj/Vbmt_ccu
# The testbench checks every expected CRC against the reference model's bitwise CRC
CCU_MODEL := dv/model/bmt_model_crc.cpp
CCU_MODEL_HDRS := dv/model/bmt_model.h dv/model/bmt_model_internal.h
CCU_TESTS ?=
CCU_JOBS ?= $(JOBS)
# CCU_SWEEP=0 leaves out the every-length sweep, which takes most of the suite's time
CCU_SWEEP ?= 1

.PHONY: test-ccu

# The sweeps spend most of their time in the unit's model, which runs about a fifth faster at -O2
$(CCU_SIM): $(CCU_SOURCES) dv/unit/ccu/tb_ccu.cpp $(CCU_MODEL) $(CCU_MODEL_HDRS) dv/unit/ccu/ccu.mk
	@echo "test-ccu: building the unit simulation"
	@mkdir -p $(CCU_BUILD)
	verilator --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module bmt_ccu -Mdir $(CCU_BUILD)/obj -CFLAGS "-O2 -std=c++17 -I$(abspath dv/model)" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	  $(CCU_SOURCES) dv/unit/ccu/tb_ccu.cpp $(CCU_MODEL) > $(CCU_BUILD)/build.log 2>&1 || \
	  { tail -30 $(CCU_BUILD)/build.log; exit 1; }

test-ccu: $(CCU_SIM)
	@echo "test-ccu: CRC context library against the bitwise CRC and catalogue check values"
	python3 dv/asm/bmt_crcctx.py
	@echo "test-ccu: generating stimulus"
	rm -rf $(CCU_BUILD)/tests
	python3 dv/unit/ccu/ccu_gen.py --jobs $(CCU_JOBS) $(if $(filter 0,$(CCU_SWEEP)),--no-sweep) $(CCU_BUILD)/tests
	@echo "test-ccu: running"
	python3 dv/unit/ccu/run_ccu.py --sim $(CCU_SIM) --tests $(CCU_BUILD)/tests --jobs $(CCU_JOBS) $(CCU_TESTS)

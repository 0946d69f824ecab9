# CRC and checksum unit testbench

CCU_BUILD := $(BUILD_DIR)/ccu
CCU_SOURCES := $(call flat_list,rtl/common/common.f) $(call flat_list,rtl/ccu/ccu.f) \
               $(call flat_list,rtl/check/ccu_chk.f)
CCU_SIM := $(CCU_BUILD)/obj/Vbmt_ccu
CCU_TESTS ?=

.PHONY: test-ccu

$(CCU_SIM): $(CCU_SOURCES) dv/unit/ccu/tb_ccu.cpp
	@echo "test-ccu: building the unit simulation"
	@mkdir -p $(CCU_BUILD)
	verilator --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module bmt_ccu -Mdir $(CCU_BUILD)/obj -CFLAGS "-O2 -std=c++17" \
	  $(CCU_SOURCES) dv/unit/ccu/tb_ccu.cpp > $(CCU_BUILD)/build.log 2>&1 || \
	  { tail -30 $(CCU_BUILD)/build.log; exit 1; }

test-ccu: $(CCU_SIM)
	@echo "test-ccu: CRC context library against the bitwise CRC and catalogue check values"
	python3 dv/asm/bmt_crcctx.py
	@echo "test-ccu: generating stimulus"
	python3 dv/unit/ccu/ccu_gen.py $(CCU_BUILD)/tests
	@echo "test-ccu: running"
	$(CCU_SIM) $(CCU_BUILD)/tests $(if $(CCU_TESTS),$(CCU_TESTS),$$(cat $(CCU_BUILD)/tests/tests.lst))

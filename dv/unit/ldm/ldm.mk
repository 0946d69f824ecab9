# Data memory arbiter unit testbench

LDM_BUILD := $(BUILD_DIR)/ldm
LDM_TB := dv/unit/ldm/tb_ldm.cpp
LDM_LISTS := rtl/common/common.f rtl/mem/ldm.f rtl/check/ldm_chk.f
LDM_SOURCES := $(foreach list,$(LDM_LISTS),$(call flat_list,$(list))) rtl/mem/macros/fakeram_512x8.sv
# The run-once initialisation code compiles without optimisation, as in the top-level testbench.
# Loops are unrolled up to four iterations only. Full unrolling turned 1.3 MB of RTL into
# 30 MB of C++, whose compile cost more than the slower simulation of rolled loops.
LDM_VFLAGS := --cc --exe --build --assert --timing -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 \
  --x-assign unique --x-initial unique --top-module bmt_ldm \
  -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" $(SIM_JOBS)

.PHONY: test-ldm

# Flop arrays at the layout size, the default size, and the PDK macro mapping
$(LDM_BUILD)/flops/Vbmt_ldm: $(LDM_SOURCES) $(LDM_TB) dv/unit/bmt_wide_bits.h dv/unit/ldm/ldm.mk
	@echo "ldm: building the testbench, flop RAMs, 64 KB"
	verilator $(LDM_VFLAGS) -Mdir $(LDM_BUILD)/flops -GDMEM_BYTES=65536 -CFLAGS -DLDM_DMEM_BYTES=65536 \
	  $(foreach list,$(LDM_LISTS),-f $(list)) $(abspath $(LDM_TB)) >$(LDM_BUILD)/flops.log 2>&1 || (tail -30 $(LDM_BUILD)/flops.log; exit 1)

$(LDM_BUILD)/full/Vbmt_ldm: $(LDM_SOURCES) $(LDM_TB) dv/unit/bmt_wide_bits.h dv/unit/ldm/ldm.mk
	@echo "ldm: building the testbench, flop RAMs, 256 KB"
	verilator $(LDM_VFLAGS) -Mdir $(LDM_BUILD)/full -GDMEM_BYTES=262144 -CFLAGS -DLDM_DMEM_BYTES=262144 \
	  $(foreach list,$(LDM_LISTS),-f $(list)) $(abspath $(LDM_TB)) >$(LDM_BUILD)/full.log 2>&1 || (tail -30 $(LDM_BUILD)/full.log; exit 1)

$(LDM_BUILD)/macros/Vbmt_ldm: $(LDM_SOURCES) $(LDM_TB) dv/unit/bmt_wide_bits.h dv/unit/ldm/ldm.mk
	@echo "ldm: building the testbench, PDK macro models, 64 KB"
	verilator $(LDM_VFLAGS) -Mdir $(LDM_BUILD)/macros -DBMT_ASAP7 -GDMEM_BYTES=65536 -CFLAGS -DLDM_DMEM_BYTES=65536 \
	  -f rtl/mem/macros.f $(foreach list,$(LDM_LISTS),-f $(list)) $(abspath $(LDM_TB)) >$(LDM_BUILD)/macros.log 2>&1 || (tail -30 $(LDM_BUILD)/macros.log; exit 1)

$(LDM_BUILD)/flops/Vbmt_ldm $(LDM_BUILD)/full/Vbmt_ldm $(LDM_BUILD)/macros/Vbmt_ldm: | $(LDM_BUILD)

$(LDM_BUILD):
	mkdir -p $@

test-ldm: $(LDM_BUILD)/flops/Vbmt_ldm $(LDM_BUILD)/full/Vbmt_ldm $(LDM_BUILD)/macros/Vbmt_ldm
	@echo "ldm: flop RAMs, 64 KB"
	$(LDM_BUILD)/flops/Vbmt_ldm
	@echo "ldm: flop RAMs, 256 KB"
	$(LDM_BUILD)/full/Vbmt_ldm mix full
	@echo "ldm: PDK macro models, 64 KB"
	$(LDM_BUILD)/macros/Vbmt_ldm mix macros
	$(LDM_BUILD)/macros/Vbmt_ldm pipeline macros

# RAM wrapper shapes: sub-banks at both sizes and the instruction memory, with and without the macros
LDM_RAM_TB := dv/unit/ldm/tb_ram_sp.cpp
LDM_RAM_CASES := 512x32_macros 2048x32_macros 4096x128_macros 4096x128_flops
LDM_RAM_BINS := $(foreach case,$(LDM_RAM_CASES),$(LDM_BUILD)/ram_$(case)/Vbmt_ram_sp)

ldm_ram_depth = $(word 1,$(subst x, ,$(word 1,$(subst _, ,$(1)))))
ldm_ram_width = $(word 2,$(subst x, ,$(word 1,$(subst _, ,$(1)))))
ldm_ram_defines = $(if $(findstring macros,$(1)),-DBMT_ASAP7 rtl/mem/macros/fakeram_512x8.sv)

$(LDM_BUILD)/ram_%/Vbmt_ram_sp: rtl/mem/bmt_ram_sp.sv rtl/mem/macros/fakeram_512x8.sv $(LDM_RAM_TB) dv/unit/ldm/ldm.mk | $(LDM_BUILD)
	@echo "ldm: building the RAM wrapper testbench, $*"
	verilator $(subst --top-module bmt_ldm,--top-module bmt_ram_sp,$(LDM_VFLAGS)) -Mdir $(LDM_BUILD)/ram_$* \
	  -GDEPTH=$(call ldm_ram_depth,$*) -GWIDTH=$(call ldm_ram_width,$*) \
	  -CFLAGS "-DRAM_DEPTH=$(call ldm_ram_depth,$*) -DRAM_WIDTH=$(call ldm_ram_width,$*)" \
	  $(call ldm_ram_defines,$*) rtl/mem/bmt_ram_sp.sv $(abspath $(LDM_RAM_TB)) \
	  >$(LDM_BUILD)/ram_$*.log 2>&1 || (tail -30 $(LDM_BUILD)/ram_$*.log; exit 1)

test-ldm: test-ldm-ram

.PHONY: test-ldm-ram
test-ldm-ram: $(LDM_RAM_BINS)
	@for case in $(LDM_RAM_CASES); do \
	  echo "ldm: RAM wrapper $$case"; \
	  $(LDM_BUILD)/ram_$$case/Vbmt_ram_sp $${case#*_} || exit 1; \
	done

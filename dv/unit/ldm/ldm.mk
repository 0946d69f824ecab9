# Data memory arbiter unit testbench

LDM_BUILD := $(BUILD_DIR)/ldm
LDM_TB := dv/unit/ldm/tb_ldm.cpp
LDM_LISTS := rtl/common/common.f rtl/mem/ldm.f rtl/check/ldm_chk.f
LDM_SOURCES := $(foreach list,$(LDM_LISTS),$(call flat_list,$(list))) rtl/mem/macros/fakeram_512x8.sv
LDM_VFLAGS := --cc --exe --build --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module bmt_ldm \
  -CFLAGS "-O1 -std=c++17" -j $(JOBS)

.PHONY: test-ldm

# Flop arrays at the layout size, the default size, and the PDK macro mapping
$(LDM_BUILD)/flops/Vbmt_ldm: $(LDM_SOURCES) $(LDM_TB) dv/unit/ldm/ldm.mk
	@echo "ldm: building the testbench, flop RAMs, 64 KB"
	verilator $(LDM_VFLAGS) -Mdir $(LDM_BUILD)/flops -GDMEM_BYTES=65536 -CFLAGS -DLDM_DMEM_BYTES=65536 \
	  $(foreach list,$(LDM_LISTS),-f $(list)) $(abspath $(LDM_TB)) >$(LDM_BUILD)/flops.log 2>&1 || (tail -30 $(LDM_BUILD)/flops.log; exit 1)

$(LDM_BUILD)/full/Vbmt_ldm: $(LDM_SOURCES) $(LDM_TB) dv/unit/ldm/ldm.mk
	@echo "ldm: building the testbench, flop RAMs, 256 KB"
	verilator $(LDM_VFLAGS) -Mdir $(LDM_BUILD)/full -GDMEM_BYTES=262144 -CFLAGS -DLDM_DMEM_BYTES=262144 \
	  $(foreach list,$(LDM_LISTS),-f $(list)) $(abspath $(LDM_TB)) >$(LDM_BUILD)/full.log 2>&1 || (tail -30 $(LDM_BUILD)/full.log; exit 1)

$(LDM_BUILD)/macros/Vbmt_ldm: $(LDM_SOURCES) $(LDM_TB) dv/unit/ldm/ldm.mk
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

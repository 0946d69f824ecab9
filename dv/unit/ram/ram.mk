# One-read one-write RAM wrapper unit testbench

RAM_BUILD := $(BUILD_DIR)/ram
RAM_TB := dv/unit/ram/tb_ram_1r1w.cpp
RAM_SOURCES := rtl/mem/bmt_ram_1r1w.sv
RAM_MACRO_SOURCES := $(call flat_list,rtl/mem/macros.f)
RAM_VFLAGS := --cc --exe --build $(SIM_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module bmt_ram_1r1w -CFLAGS "-O1 -std=c++17"

# Every shape with the register file models and as plain flops
RAM_SHAPES := 16x512 32x221 64x513 256x64 4x1024
RAM_CASES := $(foreach shape,$(RAM_SHAPES),$(shape)_macros $(shape)_flops)
RAM_BINS := $(foreach case,$(RAM_CASES),$(RAM_BUILD)/$(case)/Vbmt_ram_1r1w)
RAM_TREES := $(foreach case,$(RAM_CASES),$(RAM_BUILD)/$(case)/map/Vbmt_ram_1r1w.tree.json)

# Register files each shape must map to with the PDK define, from the array table of the memory guide
RAM_MAP_16x512 := fakeregfile_32x46:12
RAM_MAP_32x221 := fakeregfile_32x46:5
RAM_MAP_64x513 := fakeregfile_64x64:9
RAM_MAP_256x64 := fakeregfile_128x64:2
RAM_MAP_4x1024 := flops

ram_shape = $(word 1,$(subst _, ,$(1)))
ram_depth = $(word 1,$(subst x, ,$(call ram_shape,$(1))))
ram_width = $(word 2,$(subst x, ,$(call ram_shape,$(1))))
ram_defines = $(if $(findstring macros,$(1)),-DBMT_ASAP7 -f rtl/mem/macros.f)
ram_expect = $(if $(findstring macros,$(1)),$(RAM_MAP_$(call ram_shape,$(1))),flops)

.PHONY: test-ram

$(RAM_BUILD)/%/Vbmt_ram_1r1w: $(RAM_SOURCES) $(RAM_MACRO_SOURCES) $(RAM_TB) dv/unit/ram/ram.mk
	@echo "test-ram: building the testbench, $*"
	@mkdir -p $(RAM_BUILD)/$*
	verilator $(RAM_VFLAGS) -Mdir $(RAM_BUILD)/$* -GDEPTH=$(call ram_depth,$*) -GWIDTH=$(call ram_width,$*) \
	  -CFLAGS "-DRAM_DEPTH=$(call ram_depth,$*) -DRAM_WIDTH=$(call ram_width,$*)" \
	  $(call ram_defines,$*) $(RAM_SOURCES) $(abspath $(RAM_TB)) \
	  >$(RAM_BUILD)/$*.log 2>&1 || { tail -30 $(RAM_BUILD)/$*.log; exit 1; }

# The elaborated hierarchy, for the count of register files
$(RAM_BUILD)/%/map/Vbmt_ram_1r1w.tree.json: $(RAM_SOURCES) $(RAM_MACRO_SOURCES) dv/unit/ram/ram.mk
	@mkdir -p $(RAM_BUILD)/$*/map
	verilator --json-only -Wno-fatal -Wno-lint -Wno-style --top-module bmt_ram_1r1w -Mdir $(RAM_BUILD)/$*/map \
	  -GDEPTH=$(call ram_depth,$*) -GWIDTH=$(call ram_width,$*) $(call ram_defines,$*) $(RAM_SOURCES) \
	  >$(RAM_BUILD)/$*-map.log 2>&1 || { tail -30 $(RAM_BUILD)/$*-map.log; exit 1; }

test-build: $(RAM_BINS) $(RAM_TREES)

# Check the mapping, then the read data of every cycle, with random initial values
test-ram: $(RAM_BINS) $(RAM_TREES)
	@status=0; \
	$(foreach case,$(RAM_CASES),echo "test-ram: $(case)"; \
	  python3 dv/unit/ram/ram_cells.py --name ram_1r1w_$(case)_map --expect $(call ram_expect,$(case)) \
	    $(RAM_BUILD)/$(case)/map/Vbmt_ram_1r1w.tree.json || status=1; \
	  $(RAM_BUILD)/$(case)/Vbmt_ram_1r1w $(lastword $(subst _, ,$(case))) +verilator+rand+reset+2 || status=1;) \
	echo "test ram_1r1w_4x1111_refused: a shallow flop array over 4,096 bits must not elaborate"; \
	if verilator --lint-only -Wno-lint -Wno-style --top-module bmt_ram_1r1w -GDEPTH=4 -GWIDTH=1111 \
	    $(call ram_defines,macros) $(RAM_SOURCES) >$(RAM_BUILD)/refused.log 2>&1; then \
	  echo "FAIL ram_1r1w_4x1111_refused: elaborated"; status=1; \
	elif grep -q "over the flop memory limit" $(RAM_BUILD)/refused.log; then \
	  echo "PASS ram_1r1w_4x1111_refused"; \
	else \
	  echo "FAIL ram_1r1w_4x1111_refused: stopped for another reason"; tail -5 $(RAM_BUILD)/refused.log; status=1; \
	fi; \
	exit $$status

# DMA unit testbench

DMA_BUILD := $(BUILD_DIR)/dma
DMA_TB := dv/unit/dma/tb_dma.cpp
DMA_LISTS := rtl/common/common.f rtl/dma/dma.f rtl/check/dma_chk.f rtl/check/rob_chk.f
DMA_SOURCES := $(foreach list,$(DMA_LISTS),$(call flat_list,$(list)))
DMA_SIZES := 65536 262144
DMA_SIMS := $(foreach size,$(DMA_SIZES),$(DMA_BUILD)/$(size)/Vbmt_dma)
DMA_MACRO_SIM := $(DMA_BUILD)/macros/Vbmt_dma
DMA_TESTS ?=

.PHONY: test-dma

# Random initial state and assertions on, at the layout size and the default size
$(DMA_BUILD)/%/Vbmt_dma: $(DMA_SOURCES) $(DMA_TB) dv/unit/bmt_wide_bits.h dv/unit/dma/dma.mk
	@echo "test-dma: building the unit simulation, $* bytes of data memory"
	@mkdir -p $(DMA_BUILD)/$*
	verilator --cc --exe --build $(SIM_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module bmt_dma -GDMEM_BYTES=$* \
	  -Mdir $(DMA_BUILD)/$* -CFLAGS "-O2 -std=c++17 -DDMA_DMEM_BYTES=$*" \
	  $(foreach list,$(DMA_LISTS),-f $(list)) $(abspath $(DMA_TB)) > $(DMA_BUILD)/build-$*.log 2>&1 || \
	  { tail -30 $(DMA_BUILD)/build-$*.log; exit 1; }

# The same at the layout size with the write path's reorder buffer in the register file models
$(DMA_MACRO_SIM): $(DMA_SOURCES) rtl/mem/macros.f $(call flat_list,rtl/mem/macros.f) $(DMA_TB) dv/unit/bmt_wide_bits.h \
                  dv/unit/dma/dma.mk
	@echo "test-dma: building the unit simulation with the register file models"
	@mkdir -p $(DMA_BUILD)/macros
	verilator --cc --exe --build $(SIM_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module bmt_dma -GDMEM_BYTES=65536 -DBMT_ASAP7 \
	  -Mdir $(DMA_BUILD)/macros -CFLAGS "-O2 -std=c++17 -DDMA_DMEM_BYTES=65536 -DDMA_MACROS" \
	  -f rtl/mem/macros.f $(foreach list,$(DMA_LISTS),-f $(list)) $(abspath $(DMA_TB)) > $(DMA_BUILD)/build-macros.log 2>&1 || \
	  { tail -30 $(DMA_BUILD)/build-macros.log; exit 1; }

test-build: $(DMA_MACRO_SIM)

test-dma: $(DMA_SIMS) $(DMA_MACRO_SIM)
	@status=0; for sim in $(DMA_SIMS) $(DMA_MACRO_SIM); do \
	  echo "test-dma: running $$sim"; \
	  $$sim $(DMA_TESTS) || status=1; \
	done; exit $$status

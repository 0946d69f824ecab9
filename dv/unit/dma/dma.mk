# DMA unit testbench

DMA_BUILD := $(BUILD_DIR)/dma
DMA_TB := dv/unit/dma/tb_dma.cpp
DMA_LISTS := rtl/common/common.f rtl/dma/dma.f rtl/check/dma_chk.f
DMA_SOURCES := $(foreach list,$(DMA_LISTS),$(call flat_list,$(list)))
DMA_SIZES := 65536 262144
DMA_SIMS := $(foreach size,$(DMA_SIZES),$(DMA_BUILD)/$(size)/Vbmt_dma)
DMA_TESTS ?=

.PHONY: test-dma

# Random initial state and assertions on, at the layout size and the default size
$(DMA_BUILD)/%/Vbmt_dma: $(DMA_SOURCES) $(DMA_TB) dv/unit/bmt_wide_bits.h dv/unit/dma/dma.mk
	@echo "test-dma: building the unit simulation, $* bytes of data memory"
	@mkdir -p $(DMA_BUILD)/$*
	verilator --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module bmt_dma -GDMEM_BYTES=$* \
	  -Mdir $(DMA_BUILD)/$* -CFLAGS "-O2 -std=c++17 -DDMA_DMEM_BYTES=$*" \
	  $(foreach list,$(DMA_LISTS),-f $(list)) $(abspath $(DMA_TB)) > $(DMA_BUILD)/build-$*.log 2>&1 || \
	  { tail -30 $(DMA_BUILD)/build-$*.log; exit 1; }

test-dma: $(DMA_SIMS)
	@status=0; for sim in $(DMA_SIMS); do \
	  echo "test-dma: running $$sim"; \
	  $$sim $(DMA_TESTS) || status=1; \
	done; exit $$status

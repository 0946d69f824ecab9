# DMA unit testbench

DMA_BUILD := $(BUILD_DIR)/dma
DMA_TB := dv/unit/dma/tb_dma.cpp
DMA_LISTS := rtl/common/common.f rtl/dma/dma.f rtl/check/dma_chk.f
DMA_SOURCES := $(foreach list,$(DMA_LISTS),$(call flat_list,$(list)))
DMA_SIM := $(DMA_BUILD)/obj/Vbmt_dma
DMA_TESTS ?=

.PHONY: test-dma

# Random initial state, assertions on, data memory at the layout size
$(DMA_SIM): $(DMA_SOURCES) $(DMA_TB) dv/unit/dma/dma.mk
	@echo "test-dma: building the unit simulation"
	@mkdir -p $(DMA_BUILD)
	verilator --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module bmt_dma -GDMEM_BYTES=65536 \
	  -Mdir $(DMA_BUILD)/obj -CFLAGS "-O2 -std=c++17 -DDMA_DMEM_BYTES=65536" \
	  $(foreach list,$(DMA_LISTS),-f $(list)) $(abspath $(DMA_TB)) > $(DMA_BUILD)/build.log 2>&1 || \
	  { tail -30 $(DMA_BUILD)/build.log; exit 1; }

test-dma: $(DMA_SIM)
	@echo "test-dma: running"
	$(DMA_SIM) $(DMA_TESTS)

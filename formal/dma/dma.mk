# Proofs of the memory master IDs and read count

DMA_FORMAL_TASKS := axi arb

.PHONY: formal-dma $(addprefix formal-dma-,$(DMA_FORMAL_TASKS))

formal-dma: $(addprefix formal-dma-,$(DMA_FORMAL_TASKS))

$(addprefix formal-dma-,$(DMA_FORMAL_TASKS)): formal-dma-%:
	@echo "formal-dma: task $*"
	formal/run_proof.sh formal/dma/dma.sby $* $(BUILD_DIR)/formal/dma

# Proofs of the CRC reader's block requests

CCU_READER_TASKS := n1_b3 n4_b2 n4_b2_live n4_cover

.PHONY: formal-ccu_reader $(addprefix formal-ccu_reader-,$(CCU_READER_TASKS))

formal-ccu_reader: $(addprefix formal-ccu_reader-,$(CCU_READER_TASKS))

$(addprefix formal-ccu_reader-,$(CCU_READER_TASKS)): formal-ccu_reader-%:
	@echo "formal-ccu_reader: task $*"
	formal/run_proof.sh formal/ccu_reader/ccu_reader.sby $* $(BUILD_DIR)/formal/ccu_reader

# Proofs of the CRC reader's block requests

CCU_READER_TASKS := crc_b3 crc_b3_live crc_cover

.PHONY: formal-ccu_reader $(addprefix formal-ccu_reader-,$(CCU_READER_TASKS))

formal-ccu_reader: $(addprefix formal-ccu_reader-,$(CCU_READER_TASKS))

$(addprefix formal-ccu_reader-,$(CCU_READER_TASKS)): formal-ccu_reader-%:
	@echo "formal-ccu_reader: task $*"
	formal/run_proof.sh formal/ccu_reader/ccu_reader.sby $* $(BUILD_DIR)/formal/ccu_reader

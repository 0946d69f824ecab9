# Proof of one fold step against the bitwise CRC

CCU_FOLD_BUILD := $(BUILD_DIR)/formal

.PHONY: formal-ccu

formal-ccu:
	@mkdir -p $(CCU_FOLD_BUILD)
	@echo "formal-ccu: fold step against the bitwise CRC, free polynomial, two sizes"
	cd formal/ccu_fold && sby -f --prefix $(abspath $(CCU_FOLD_BUILD))/ccu_fold ccu_fold.sby

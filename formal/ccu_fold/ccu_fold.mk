# Proof of one fold step against the bitwise CRC

CCU_FOLD_TASKS := deg4_lanes2 deg3_lanes4

.PHONY: formal-ccu $(addprefix formal-ccu-,$(CCU_FOLD_TASKS))

formal-ccu: $(addprefix formal-ccu-,$(CCU_FOLD_TASKS))

$(addprefix formal-ccu-,$(CCU_FOLD_TASKS)): formal-ccu-%:
	@echo "formal-ccu: fold step against the bitwise CRC, free polynomial, task $*"
	formal/run_proof.sh formal/ccu_fold/ccu_fold.sby $* $(BUILD_DIR)/formal/ccu_fold

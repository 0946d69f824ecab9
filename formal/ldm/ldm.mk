# Proofs of the data memory window grants

LDM_FORMAL_TASKS := window window_a6 window_cover insert insert_cover

.PHONY: formal-ldm $(addprefix formal-ldm-,$(LDM_FORMAL_TASKS))

formal-ldm: $(addprefix formal-ldm-,$(LDM_FORMAL_TASKS))

$(addprefix formal-ldm-,$(LDM_FORMAL_TASKS)): formal-ldm-%:
	@echo "formal-ldm: task $*"
	formal/run_proof.sh formal/ldm/ldm.sby $* $(BUILD_DIR)/formal/ldm

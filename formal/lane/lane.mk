# Proofs of the divergence stack and of the masked vector register write path

LANE_FORMAL_TASKS := stack vrf valu

.PHONY: formal-lane $(addprefix formal-lane-,$(LANE_FORMAL_TASKS))

formal-lane: $(addprefix formal-lane-,$(LANE_FORMAL_TASKS))

$(addprefix formal-lane-,$(LANE_FORMAL_TASKS)): formal-lane-%:
	@echo "formal-lane: task $* (stack bounded to 20 cycles, vrf and valu unbounded)"
	formal/run_proof.sh formal/lane/lane.sby $* $(BUILD_DIR)/formal/lane

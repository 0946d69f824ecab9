# Proofs of the divergence stack and of the masked vector register write path

LANE_FORMAL_BUILD := $(BUILD_DIR)/formal

.PHONY: formal-lane

formal-lane:
	@mkdir -p $(LANE_FORMAL_BUILD)
	@echo "formal-lane: stack restore masks, bounded to 20 cycles"
	cd formal/lane && sby -f --prefix $(abspath $(LANE_FORMAL_BUILD))/lane lane.sby stack
	@echo "formal-lane: vector register byte write enables, unbounded"
	cd formal/lane && sby -f --prefix $(abspath $(LANE_FORMAL_BUILD))/lane lane.sby vrf
	@echo "formal-lane: vector ALU write enables against EXEC and the mask, unbounded"
	cd formal/lane && sby -f --prefix $(abspath $(LANE_FORMAL_BUILD))/lane lane.sby valu

# Commands of the synthesis, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab $(addprefix elab-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

# Elaborate for synthesis and refuse latches, loops, undriven and multiply driven nets
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@printf '%s\n' $(call flat_list,rtl/bmt_$*.f) > $(BUILD_DIR)/elab/$*.f
	@echo "elab: bmt_dsp_$*"
	$(GATESYN) lint --top bmt_dsp_$* --rules chip --no-latches -f $(BUILD_DIR)/elab/$*.f

# Commands of the synthesis, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy
SYNTH_DMEM_BYTES ?= 262144
SYNTH_THREADS ?= 8

.PHONY: elab $(addprefix elab-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

# Elaborate for synthesis and refuse latches, loops, undriven and multiply driven nets
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@printf '%s\n' $(call flat_list,rtl/bmt_$*.f) > $(BUILD_DIR)/elab/$*.f
	@echo "elab: bmt_dsp_$*"
	$(GATESYN) lint --top bmt_dsp_$* --rules chip --no-latches -f $(BUILD_DIR)/elab/$*.f

.PHONY: synth $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

# Synthesize each build at the slow corner and report its worst paths
$(addprefix synth-,$(BUILDS)): synth-%:
	@mkdir -p $(BUILD_DIR)/synth
	@printf '%s\n' $(call flat_list,rtl/bmt_$*.f) > $(BUILD_DIR)/synth/$*.f
	@echo "synth: bmt_dsp_$* at the slow corner"
	set -o pipefail; $(GATESYN) tools/synth.tcl bmt_dsp_$* $(BUILD_DIR)/synth/$*.f $(BUILD_DIR)/synth/$* \
	  $(SYNTH_DMEM_BYTES) $(SYNTH_THREADS) 2>&1 | tee $(BUILD_DIR)/synth/$*.log

.PHONY: test-top-sim2

# Build the top-level harness with the second simulator and run the top-level list
# Poppy's model has no scope table, so the harness sets the reset synchronizers
# through VPI, which Poppy gives only to public variables and only with --vpi.
POPPY_TB_OBJ := $(BUILD_DIR)/tb-poppy/obj
POPPY_TB_VFLAGS = $(subst $(TB_OBJ),$(POPPY_TB_OBJ),$(TB_VFLAGS)) --vpi -CFLAGS -DBMT_TB_VPI
test-top-sim2:
	@mkdir -p $(POPPY_TB_OBJ)
	$(POPPY) verilate $(POPPY_TB_VFLAGS) -f rtl/bmt_inline.f \
	  $(addprefix -f ,$(TB_CHECK_LISTS)) $(TB_SV) $(abspath $(addprefix $(TB_DIR)/,$(TB_CPP))) $(abspath $(MODEL_SRCS))
	python3 $(TB_DIR)/run_top.py --bin $(POPPY_TB_OBJ)/bmt_tb --list dv/tests/test_list.txt \
	  --build $(BUILD_DIR)/tb-poppy --jobs $(TB_JOBS) --seed $(TB_SEED)


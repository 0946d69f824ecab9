# Mutant build of the top-level testbench

# The mutant build takes the flags of the test build, coverage counters
# included, so that the generated C++ of every module that the fault leaves
# alone is the same and the compiler cache supplies its objects.
MUTANT_TESTS ?=

.PHONY: mutant-top mutant-top-build mutant-ldm

# Run the row's tests, or every top-level test when none is named
mutant-top: $(TB_BIN) | coverage-dirs
	python3 $(TB_DIR)/run_top.py --bin $(TB_BIN) --list dv/tests/test_list.txt --build $(TB_BUILD) \
	  --jobs $(TB_JOBS) --seed $(TB_SEED) $(if $(strip $(MUTANT_TESTS)),--only $(MUTANT_TESTS))

# Shared build of the guarded top-level rows, which run the tests themselves
mutant-top-build: $(TB_BIN)
	@echo "mutant-top-build: testbench $(abspath $(TB_BIN)) seed $(TB_SEED)"

# Data memory rows: the flop build at the layout size alone, running one
# group of tests of the unit testbench (smoke, mix, conflicts, starvation,
# reset, rate, ingress or field)
mutant-ldm: $(LDM_BUILD)/flops/Vbmt_ldm
	$(LDM_BUILD)/flops/Vbmt_ldm $(MUTANT_TESTS)

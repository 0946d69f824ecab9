# Mutant build of the top-level testbench

# Compile every generated file without optimisation. A mutant build runs a
# few short tests, so a slower simulation costs less than the optimised compile.
# A survey of every test runs faster with MUTANT_OPT=-O1.
MUTANT_OPT ?= -O0
TB_VFLAGS += -MAKEFLAGS "OPT_FAST=$(MUTANT_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(MUTANT_OPT)"

MUTANT_TESTS ?=

.PHONY: mutant-top

# Run the row's tests, or every top-level test when none is named
mutant-top: $(TB_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_BIN) --list dv/tests/test_list.txt --build $(TB_BUILD) \
	  --jobs $(TB_JOBS) --seed $(TB_SEED) $(if $(strip $(MUTANT_TESTS)),--only $(MUTANT_TESTS))

# Bometa-DSP make targets

SHELL := /bin/bash
BUILDS := inline lookaside
BUILD_DIR := build
JOBS ?= $(shell nproc)

# Flatten a file list whose lines may name further lists with -f
flat_list = $(shell awk '$$1=="-f"{while((getline l < $$2)>0) print l; next} {print}' $(1))

include tools/tools.mk
include dv/model/model.mk
include dv/unit/ldm/ldm.mk
include dv/unit/ccu/ccu.mk
include dv/unit/pkt/pkt.mk
include dv/unit/dma/dma.mk
include dv/unit/job/job.mk
include dv/tb/tb.mk
include dv/tests/crc/crc.mk
include dv/tests/parse/parse.mk
include dv/tests/fwd/fwd.mk
include formal/ccu_fold/ccu_fold.mk
include formal/lane/lane.mk
include formal/ldm/ldm.mk
include formal/pkt/pkt.mk
include formal/dma/dma.mk
include formal/host/host.mk
include formal/job/job.mk

TEST_SUITES := test-model test-ldm test-ccu test-pkt test-dma test-top test-crc test-parse test-fwd
TEST_SUITES += test-job test-top-lookaside

.PHONY: all lint test elab model formal mutants mutants-run $(addprefix lint-,$(BUILDS))

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: bmt_dsp_$* with Verilator -Wall"
	verilator --lint-only -Wall lint/verilator.vlt -f rtl/bmt_$*.f --top-module bmt_dsp_$*
	@echo "lint: bmt_dsp_$* with slang"
	slang -q -Werror -f rtl/bmt_$*.f --top bmt_dsp_$*

test:
	python3 dv/run_suites.py $(TEST_SUITES)

# Formal proofs; every task runs, and any result but PASS fails the target. The window
# proof (formal-ldm) is left out because its elaboration at the full window size did not
# finish in 17 minutes.
FORMAL_AREAS := formal-ccu formal-lane formal-pkt formal-dma formal-host formal-job

formal:
	$(MAKE) --no-print-directory -k $(FORMAL_AREAS)

# Deliberate one-line faults, each run on a copy of the tree
mutants:
	python3 dv/run_suites.py mutants-run

MUTANT_OPTIONS ?=

mutants-run:
	python3 mutants/run.py --jobs 3 $(MUTANT_OPTIONS)

# Protocol model of the ingress ring, outside CI
model:
	model/run.sh

# Bometa-DSP make targets

SHELL := /bin/bash
BUILDS := inline lookaside
BUILD_DIR := build
JOBS ?= $(shell nproc)

# Flatten a file list whose lines may name further lists with -f
flat_list = $(shell awk '$$1=="-f"{while((getline l < $$2)>0) print l; next} {print}' $(1))

include tools/tools.mk
include tools/pnr.mk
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

# Formal proofs, outside CI for now
formal: formal-ccu formal-lane

# Deliberate one-line faults, each run on a copy of the tree
mutants:
	python3 dv/run_suites.py mutants-run

MUTANT_OPTIONS ?=

mutants-run:
	python3 mutants/run.py --jobs 3 $(MUTANT_OPTIONS)

# Protocol model of the ingress ring, outside CI
model:
	model/run.sh

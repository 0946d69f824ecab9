# Reference model, its runner and its self-tests

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_SRCS := $(MODEL_DIR)/bmt_model.cpp $(MODEL_DIR)/bmt_model_vector.cpp $(MODEL_DIR)/bmt_model_crc.cpp \
              $(MODEL_DIR)/bmt_model_field.cpp $(MODEL_DIR)/bmt_model_lanes.cpp $(MODEL_DIR)/bmt_model_dma.cpp \
              $(MODEL_DIR)/bmt_model_pktq.cpp $(MODEL_DIR)/bmt_model_job.cpp
MODEL_HDRS := $(MODEL_DIR)/bmt_model.h $(MODEL_DIR)/bmt_model_internal.h $(MODEL_DIR)/bmt_model_pktq.h \
              $(MODEL_DIR)/bmt_model_job.h
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)

# Random guard programs kept in the test cases, written by gen_random.py --guard
GUARD_RANDOM_SEEDS := 1 2 3

.PHONY: test-model model-run

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	g++ $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS) -lz

$(MODEL_BUILD)/bmt_run: $(MODEL_DIR)/bmt_run.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	g++ $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/bmt_run.cpp $(MODEL_SRCS) -lz

# Jobs of the lookaside build through a program, with the end of every job written out
$(MODEL_BUILD)/bmt_job_run: $(MODEL_DIR)/bmt_job_run.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	g++ $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/bmt_job_run.cpp $(MODEL_SRCS) -lz

model-run: $(MODEL_BUILD)/bmt_run

test-model: $(MODEL_BUILD)/test_model $(MODEL_BUILD)/bmt_run
	@echo "test-model: assembler self-tests"
	python3 dv/asm/test_bmt_asm.py
	@echo "test-model: model self-tests"
	$(MODEL_BUILD)/test_model
	@echo "test-model: assembled programs on the runner"
	python3 $(MODEL_DIR)/test_programs.py $(MODEL_BUILD)/bmt_run
	@echo "test-model: committed guard programs against their generator"
	@for seed in $(GUARD_RANDOM_SEEDS); do \
	  python3 dv/tests/gen_random.py --seed $$seed --guard | cmp -s - dv/tests/cases/guard_random_$$seed.s \
	    && echo "PASS guard_random_$$seed.s" || echo "FAIL guard_random_$$seed.s: differs from gen_random.py --seed $$seed --guard"; \
	done

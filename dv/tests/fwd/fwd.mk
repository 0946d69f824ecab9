# Forwarding program tests

FWD_BUILD := $(BUILD_DIR)/fwd
FWD_LIST := dv/tests/fwd/fwd_list.txt
FWD_MODEL := $(FWD_BUILD)/fwd_model
FWD_JOBS ?= $(JOBS)

ifeq ($(MODEL_SRCS),)
$(error dv/tests/fwd/fwd.mk needs the make include of the model first)
endif

.PHONY: test-fwd

$(FWD_MODEL): dv/tests/fwd/fwd_model.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(FWD_BUILD)
	g++ $(MODEL_CXXFLAGS) -o $@ dv/tests/fwd/fwd_model.cpp $(MODEL_SRCS) -lz

test-fwd: $(FWD_MODEL)
	@echo "test-fwd: forwarding program on the model against scapy and tshark"
	python3 dv/tests/fwd/run_fwd.py --model $(FWD_MODEL) --list $(FWD_LIST) --build $(FWD_BUILD) --jobs $(FWD_JOBS)

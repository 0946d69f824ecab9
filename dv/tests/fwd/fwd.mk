# Forwarding program tests on the model and on the whole inline build

FWD_BUILD := $(BUILD_DIR)/fwd
FWD_LIST := dv/tests/fwd/fwd_list.txt
FWD_MODEL := $(FWD_BUILD)/fwd_model
FWD_JOBS ?= $(JOBS)

ifeq ($(and $(TB_BIN),$(MODEL_SRCS)),)
$(error dv/tests/fwd/fwd.mk needs the make includes of the model and the testbench first)
endif

.PHONY: test-fwd

$(FWD_MODEL): dv/tests/fwd/fwd_model.cpp dv/tb/bmt_fwd_files.h $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(FWD_BUILD)
	g++ $(MODEL_CXXFLAGS) -I$(TB_DIR) -o $@ dv/tests/fwd/fwd_model.cpp $(MODEL_SRCS) -lz

test-fwd: $(FWD_MODEL) $(TB_BIN) | coverage-dirs
	@echo "test-fwd: forwarding program against scapy, tshark and the model, traffic, resets and ring fill"
	python3 dv/tests/fwd/run_fwd.py --model $(FWD_MODEL) --bin $(TB_BIN) --list $(FWD_LIST) --build $(FWD_BUILD) \
	  --jobs $(FWD_JOBS)

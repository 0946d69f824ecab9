# Forwarding program and traffic tests at the top level

FWD_BUILD := $(BUILD_DIR)/fwd
FWD_LIST := dv/tests/fwd/fwd_list.txt
FWD_JOBS ?= $(JOBS)

ifeq ($(TB_BIN),)
$(error dv/tests/fwd/fwd.mk needs the make include of the testbench first)
endif

.PHONY: test-fwd test-fwd-long

test-fwd: $(TB_BIN)
	@echo "test-fwd: forwarding program against scapy, tshark and the model, traffic, resets and ring fill"
	python3 dv/tests/fwd/run_fwd.py --bin $(TB_BIN) --list $(FWD_LIST) --build $(FWD_BUILD) --jobs $(FWD_JOBS)

# Line rate and backpressure over 10,000 frames each
test-fwd-long: $(TB_BIN)
	@echo "test-fwd-long: 10,000 frames at line rate, with and without egress backpressure"
	python3 dv/tests/fwd/run_fwd.py --bin $(TB_BIN) --list $(FWD_LIST) --build $(FWD_BUILD) --jobs $(FWD_JOBS) \
	  --group long

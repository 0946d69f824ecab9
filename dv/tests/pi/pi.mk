# Protection information programs at the top level

PI_BUILD := $(BUILD_DIR)/pi
PI_LIST := dv/tests/pi/pi_list.txt
PI_JOBS ?= $(JOBS)

ifeq ($(and $(TB_BIN),$(MODEL_BUILD)),)
$(error dv/tests/pi/pi.mk needs the make includes of the model and the testbench first)
endif

.PHONY: test-pi

test-pi: $(TB_BIN) $(MODEL_BUILD)/bmt_run | coverage-dirs
	@echo "test-pi: PI verify and generate with vguard against the Python reference, and their rate"
	python3 dv/tests/pi/run_pi.py --bin $(TB_BIN) --model $(MODEL_BUILD)/bmt_run --list $(PI_LIST) --build $(PI_BUILD) --jobs $(PI_JOBS)

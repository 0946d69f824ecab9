# Parse-and-rewrite, gather and field extract rate tests at the top level

PARSE_BUILD := $(BUILD_DIR)/parse
PARSE_LIST := dv/tests/parse/parse_list.txt
PARSE_JOBS ?= $(JOBS)

ifeq ($(and $(TB_BIN),$(MODEL_BUILD)),)
$(error dv/tests/parse/parse.mk needs the make includes of the model and the testbench first)
endif

.PHONY: test-parse

test-parse: $(TB_BIN) $(MODEL_BUILD)/bmt_run | coverage-dirs
	@echo "test-parse: parse and rewrite against scapy and the model, gather and extract rates"
	python3 dv/tests/parse/run_parse.py --bin $(TB_BIN) --model $(MODEL_BUILD)/bmt_run --list $(PARSE_LIST) \
	  --build $(PARSE_BUILD) --jobs $(PARSE_JOBS)

# CRC and checksum tests at the top level

CRC_BUILD := $(BUILD_DIR)/crc
CRC_LIST := dv/tests/crc/crc_list.txt
CRC_JOBS ?= $(JOBS)

ifeq ($(and $(TB_BIN),$(MODEL_BUILD)),)
$(error dv/tests/crc/crc.mk needs the make includes of the model and the testbench first)
endif

.PHONY: test-crc

test-crc: $(TB_BIN) $(MODEL_BUILD)/bmt_run | coverage-dirs
	@echo "test-crc: CRC sweeps, scapy checksums, incremental updates and the CRC-32C and checksum rate"
	python3 dv/tests/crc/run_crc.py --bin $(TB_BIN) --model $(MODEL_BUILD)/bmt_run --list $(CRC_LIST) --build $(CRC_BUILD) --jobs $(CRC_JOBS)

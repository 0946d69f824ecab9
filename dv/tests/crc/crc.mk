# CRC and checksum tests at the top level

CRC_BUILD := $(BUILD_DIR)/crc
CRC_LIST := dv/tests/crc/crc_list.txt
CRC_JOBS ?= $(JOBS)

ifeq ($(TB_BIN),)
$(error dv/tests/crc/crc.mk needs the testbench make include dv/tb/tb.mk first)
endif

.PHONY: test-crc

test-crc: $(TB_BIN)
	@echo "test-crc: CRC sweeps, scapy checksums, incremental updates and the CRC-32C and checksum rate"
	python3 dv/tests/crc/run_crc.py --bin $(TB_BIN) --list $(CRC_LIST) --build $(CRC_BUILD) --jobs $(CRC_JOBS)

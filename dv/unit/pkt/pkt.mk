# Packet port unit testbench

PKT_BUILD := $(BUILD_DIR)/pkt
PKT_TB := dv/unit/pkt/tb_pkt.cpp
PKT_LISTS := rtl/common/common.f rtl/pkt/pkt.f rtl/check/pkt_chk.f
PKT_SOURCES := $(foreach list,$(PKT_LISTS),$(call flat_list,$(list)))
PKT_FRAMES := $(PKT_BUILD)/frames.txt
PKT_TESTS ?= all
# The run-once initialisation code compiles without optimisation, as in the top-level testbench
PKT_VFLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module bmt_pkt_port \
  -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lz $(SIM_JOBS)

.PHONY: test-pkt

# The layout size fills the ring quickly; the default size checks placement at full depth
$(PKT_BUILD)/small/Vbmt_pkt_port: $(PKT_SOURCES) $(PKT_TB) dv/unit/bmt_wide_bits.h dv/unit/pkt/pkt.mk | $(PKT_BUILD)
	@echo "pkt: building the testbench, 64 KB data memory"
	verilator $(PKT_VFLAGS) -Mdir $(PKT_BUILD)/small -GDMEM_BYTES=65536 -GRING_BYTES=32768 \
	  -CFLAGS -DPKT_DMEM_BYTES=65536 $(foreach list,$(PKT_LISTS),-f $(list)) $(abspath $(PKT_TB)) \
	  >$(PKT_BUILD)/small.log 2>&1 || (tail -30 $(PKT_BUILD)/small.log; exit 1)

$(PKT_BUILD)/full/Vbmt_pkt_port: $(PKT_SOURCES) $(PKT_TB) dv/unit/bmt_wide_bits.h dv/unit/pkt/pkt.mk | $(PKT_BUILD)
	@echo "pkt: building the testbench, 256 KB data memory"
	verilator $(PKT_VFLAGS) -Mdir $(PKT_BUILD)/full -GDMEM_BYTES=262144 -GRING_BYTES=131072 \
	  -CFLAGS -DPKT_DMEM_BYTES=262144 $(foreach list,$(PKT_LISTS),-f $(list)) $(abspath $(PKT_TB)) \
	  >$(PKT_BUILD)/full.log 2>&1 || (tail -30 $(PKT_BUILD)/full.log; exit 1)

$(PKT_FRAMES): dv/unit/pkt/pkt_frames.py | $(PKT_BUILD)
	@echo "pkt: building the frames with scapy"
	python3 dv/unit/pkt/pkt_frames.py $@

$(PKT_BUILD):
	mkdir -p $@

# A failed test that dv/known_issues.txt lists does not fail the target
test-pkt: $(PKT_BUILD)/small/Vbmt_pkt_port $(PKT_BUILD)/full/Vbmt_pkt_port $(PKT_FRAMES)
	@echo "pkt: 64 KB data memory"
	python3 dv/run_known.py -- $(PKT_BUILD)/small/Vbmt_pkt_port $(PKT_FRAMES) $(PKT_TESTS)
	@echo "pkt: 256 KB data memory"
	python3 dv/run_known.py -- $(PKT_BUILD)/full/Vbmt_pkt_port $(PKT_FRAMES) \
	  $(if $(filter all,$(PKT_TESTS)),placement,$(PKT_TESTS)) full

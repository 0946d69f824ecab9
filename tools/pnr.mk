# Layout, equivalence and gate-level targets

.PHONY: pnr pnr-summary

# Lay out every unit of syn/pnr/units.txt, then list the results
PNR_UNITS := $(shell awk '!/^\#/ && NF {print $$1"-"$$2}' syn/pnr/units.txt)

pnr:
	@status=0; for unit in $(PNR_UNITS); do tools/pnr_unit.sh $$unit || status=1; done; \
	  $(MAKE) --no-print-directory pnr-summary; exit $$status

pnr-summary:
	@echo "pnr: results at 65,536 bytes of data memory"
	@for unit in $(PNR_UNITS); do cat $(BUILD_DIR)/pnr/$$unit/result.txt 2>/dev/null || echo "$$unit: not run"; done

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	tools/pnr_unit.sh $*

.PHONY: gate-reset $(addprefix gate-reset-,$(BUILDS))

gate-reset: $(addprefix gate-reset-,$(BUILDS))

# Release the reset of each synthesized build from unknown state in the simulator
GATE_CELLS := $(foreach group,SIMPLE AO OA INVBUF,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(group)_RVT_*.v)) \
              $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_*.v)
GATE_DEFINE_lookaside := -DBMT_LOOKASIDE

$(addprefix gate-reset-,$(BUILDS)): gate-reset-%:
	@mkdir -p $(BUILD_DIR)/gate
	@test -f $(BUILD_DIR)/synth/$*/bmt_dsp_$*.v || { echo "gate-reset: no netlist, run make synth-$* first"; exit 1; }
	@echo "gate-reset: bmt_dsp_$* netlist from unknown state"
	set -o pipefail; $(POPPY) sim --timescale 1ns/1ps -nospecify $(GATE_DEFINE_$*) --top bmt_gate_reset_tb \
	  rtl/common/bmt_pkg.sv $(GATE_CELLS) rtl/mem/macros/fakeram_512x8.sv \
	  $(BUILD_DIR)/synth/$*/bmt_dsp_$*.v dv/gate/bmt_gate_reset_tb.sv --seed 1 2>&1 | tee $(BUILD_DIR)/gate/reset_$*.log

# pnr-drum: the stock OpenROAD flow scripts take pundit_drum to a routed ASAP7 layout in
# $(BUILD)/pnr-drum. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_DRUM_DIR := $(BUILD)/pnr-drum
PNR_DRUM_CONFIG := $(CURDIR)/flow/drum/config.mk

.PHONY: pnr-drum

# The flow ends with status 0 whatever its slack and DRC figures, so the verdict comes from
# flow/pnr_verdict.py, which reads them from the finished run.
pnr-drum:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-drum: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_DRUM_DIR)
	@$(MAKE) -C $(PNR_DRUM_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_DRUM_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_DRUM_DIR) \
	  || { echo "FAIL pnr-drum (logs in $(PNR_DRUM_DIR)/logs)"; exit 1; }
	@python3 flow/pnr_verdict.py pnr-drum $(PNR_DRUM_DIR) pundit_drum

# gls-drum: Icarus simulation of the synthesized pundit_drum netlist of a pnr-drum run
# (PNR_DRUM_DIR names it) on the platform's standard-cell models, with flow/drum's testbench.
# Runs outside the per-landing checks, like pnr-drum.
GLS_DRUM_DIR := $(BUILD)/gls-drum
GLS_DRUM_RESULTS = $(PNR_DRUM_DIR)/results/asap7/pundit_drum/base
# The COLUMNS the flow lays out, read from its settings.
GLS_DRUM_COLUMNS := $(shell sed -n 's/^PDRUM_COLUMNS[[:space:]]*?=[[:space:]]*//p' flow/drum/config.mk)
GLS_DRUM_FILES := flow/drum/pdrum_gls_tb.sv
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gls-drum

gls-drum:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -d "$${FLOW_HOME}/platforms/asap7/verilog/stdcell" ]; then \
	  echo "FAIL gls-drum: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@command -v $(IVERILOG) >/dev/null && command -v $(VVP) >/dev/null \
	  || { echo "FAIL gls-drum: $(IVERILOG) or $(VVP) not found"; exit 1; }
	@[ -n "$(GLS_DRUM_COLUMNS)" ] || { echo "FAIL gls-drum: no PDRUM_COLUMNS in flow/drum/config.mk"; exit 1; }
	@mkdir -p $(GLS_DRUM_DIR)
	@netlist=$(GLS_DRUM_RESULTS)/1_synth.v; \
	[ -f "$$netlist" ] || netlist=$(GLS_DRUM_RESULTS)/1_2_yosys.v; \
	if [ ! -f "$$netlist" ]; then echo "FAIL gls-drum: no synthesized netlist in $(GLS_DRUM_RESULTS)"; exit 1; fi; \
	echo "gls-drum: netlist $$netlist, COLUMNS $(GLS_DRUM_COLUMNS)"; \
	cells="$${FLOW_HOME}/platforms/asap7/verilog/stdcell"; \
	$(IVERILOG) -g2012 -o $(GLS_DRUM_DIR)/gls.vvp -s pdrum_gls_tb -P pdrum_gls_tb.COLUMNS=$(GLS_DRUM_COLUMNS) \
	    $$cells/*RVT*.v $$cells/empty.v "$$netlist" $(GLS_DRUM_FILES) >$(GLS_DRUM_DIR)/compile.log 2>&1 \
	  || { tail -20 $(GLS_DRUM_DIR)/compile.log; echo "FAIL gls-drum: Icarus could not compile the netlist"; exit 1; }; \
	$(VVP) -n $(GLS_DRUM_DIR)/gls.vvp 2>&1 | tee $(GLS_DRUM_DIR)/run.log; \
	grep -qx 'PASS gls-drum' $(GLS_DRUM_DIR)/run.log \
	  || { grep -q '^FAIL gls-drum' $(GLS_DRUM_DIR)/run.log \
	       || echo "FAIL gls-drum: the simulation did not finish"; exit 1; }

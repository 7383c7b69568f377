# gls: Icarus simulation of the flow's synthesized pundit_calc netlist on the platform's
# standard-cell models and a program-store macro model of our own. Runs outside the
# per-landing checks, so it is not added to TESTS. PNR_DIR names the flow run to take it from.
PNR_DIR ?= $(BUILD)/pnr
GLS_DIR := $(BUILD)/gls
GLS_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
# Empty: the flow's 1_synth.v, or 1_2_yosys.v where the flow writes the netlist under that name.
GLS_NETLIST ?=
# Must match PCALC_DIGITS in flow/asap7/config.mk.
GLS_DIGITS ?= 16
GLS_UCODE := ucode/mul.hex
GLS_FILES := rtl/pcalc_pkg.sv flow/gls/fakeram7_256x32.sv flow/gls/pcalc_gls_tb.sv
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gls

gls:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -d "$${FLOW_HOME}/platforms/asap7/verilog/stdcell" ]; then \
	  echo "FAIL gls: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@command -v $(IVERILOG) >/dev/null && command -v $(VVP) >/dev/null \
	  || { echo "FAIL gls: $(IVERILOG) or $(VVP) not found"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@netlist="$(GLS_NETLIST)"; \
	if [ -z "$$netlist" ]; then \
	  netlist=$(GLS_RESULTS)/1_synth.v; \
	  [ -f "$$netlist" ] || netlist=$(GLS_RESULTS)/1_2_yosys.v; \
	fi; \
	if [ ! -f "$$netlist" ]; then echo "FAIL gls: no synthesized netlist in $(GLS_RESULTS)"; exit 1; fi; \
	echo "gls: netlist $$netlist"; \
	cells="$${FLOW_HOME}/platforms/asap7/verilog/stdcell"; \
	$(IVERILOG) -g2012 -o $(GLS_DIR)/gls.vvp -s pcalc_gls_tb -P pcalc_gls_tb.DIGITS=$(GLS_DIGITS) \
	    $$cells/*RVT*.v $$cells/empty.v "$$netlist" $(GLS_FILES) >$(GLS_DIR)/compile.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/compile.log; echo "FAIL gls: Icarus could not compile the netlist"; exit 1; }; \
	$(VVP) -n $(GLS_DIR)/gls.vvp +ucode=$(GLS_UCODE) 2>&1 | tee $(GLS_DIR)/run.log \
	  || { echo "FAIL gls (log in $(GLS_DIR)/run.log)"; exit 1; }; \
	grep -qx 'PASS gls' $(GLS_DIR)/run.log || { echo "FAIL gls: the simulation did not finish"; exit 1; }

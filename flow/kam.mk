# pnr-kam: the stock OpenROAD flow scripts take pundit_kam to a routed ASAP7 layout in
# $(BUILD)/pnr-kam. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_KAM_DIR := $(BUILD)/pnr-kam
PNR_KAM_CONFIG := $(CURDIR)/flow/kam/config.mk

.PHONY: pnr-kam

# The flow ends with status 0 whatever its slack and DRC figures, so the verdict comes from
# flow/pnr_verdict.py, which reads them from the finished run.
pnr-kam:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-kam: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_KAM_DIR)
	@$(MAKE) -C $(PNR_KAM_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_KAM_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_KAM_DIR) \
	  || { echo "FAIL pnr-kam (logs in $(PNR_KAM_DIR)/logs)"; exit 1; }
	@python3 flow/pnr_verdict.py pnr-kam $(PNR_KAM_DIR) pundit_kam

# gls-kam: Icarus simulation of that run's synthesized netlist on the platform's standard-cell
# models, with flow/kam/pkam_gls_tb.sv. Outside the per-landing checks, after pnr-kam;
# PNR_KAM_DIR names another run to take the netlist from.
GLS_KAM_DIR := $(BUILD)/gls-kam
GLS_KAM_RESULTS = $(PNR_KAM_DIR)/results/asap7/pundit_kam/base
# Must match PKAM_WORDS in flow/kam/config.mk.
GLS_KAM_WORDS ?= 64
GLS_KAM_TB := flow/kam/pkam_gls_tb.sv
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gls-kam

gls-kam:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -d "$${FLOW_HOME}/platforms/asap7/verilog/stdcell" ]; then \
	  echo "FAIL gls-kam: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@command -v $(IVERILOG) >/dev/null && command -v $(VVP) >/dev/null \
	  || { echo "FAIL gls-kam: $(IVERILOG) or $(VVP) not found"; exit 1; }
	@mkdir -p $(GLS_KAM_DIR)
	@netlist=$(GLS_KAM_RESULTS)/1_synth.v; \
	[ -f "$$netlist" ] || netlist=$(GLS_KAM_RESULTS)/1_2_yosys.v; \
	if [ ! -f "$$netlist" ]; then echo "FAIL gls-kam: no synthesized netlist in $(GLS_KAM_RESULTS)"; exit 1; fi; \
	echo "gls-kam: netlist $$netlist"; \
	cells="$${FLOW_HOME}/platforms/asap7/verilog/stdcell"; \
	$(IVERILOG) -g2012 -o $(GLS_KAM_DIR)/gls.vvp -s pkam_gls_tb -P pkam_gls_tb.WORDS=$(GLS_KAM_WORDS) \
	    $$cells/*RVT*.v $$cells/empty.v "$$netlist" $(GLS_KAM_TB) >$(GLS_KAM_DIR)/compile.log 2>&1 \
	  || { tail -20 $(GLS_KAM_DIR)/compile.log; echo "FAIL gls-kam: Icarus could not compile the netlist"; exit 1; }; \
	$(VVP) -n $(GLS_KAM_DIR)/gls.vvp 2>&1 | tee $(GLS_KAM_DIR)/run.log \
	  || { echo "FAIL gls-kam (log in $(GLS_KAM_DIR)/run.log)"; exit 1; }; \
	grep -qx 'PASS gls-kam' $(GLS_KAM_DIR)/run.log || { echo "FAIL gls-kam: see $(GLS_KAM_DIR)/run.log"; exit 1; }

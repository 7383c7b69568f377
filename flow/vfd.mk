# pnr-vfd: the stock OpenROAD flow scripts take pundit_vfd to a routed ASAP7 layout in
# $(BUILD)/pnr-vfd. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_VFD_DIR := $(BUILD)/pnr-vfd
PNR_VFD_CONFIG := $(CURDIR)/flow/vfd/config.mk

.PHONY: pnr-vfd

# The flow ends with status 0 whatever its slack and DRC figures, so the verdict comes from
# flow/pnr_verdict.py, which reads them from the finished run.
pnr-vfd:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-vfd: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_VFD_DIR)
	@$(MAKE) -C $(PNR_VFD_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_VFD_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_VFD_DIR) \
	  || { echo "FAIL pnr-vfd (logs in $(PNR_VFD_DIR)/logs)"; exit 1; }
	@python3 flow/pnr_verdict.py pnr-vfd $(PNR_VFD_DIR) pundit_vfd

# gls-vfd: Icarus simulation of that run's synthesized netlist on the platform's standard-cell
# models, started from X. Outside the per-landing checks like pnr-vfd; PNR_VFD_DIR names the
# flow run to take the netlist from.
GLS_VFD_DIR := $(BUILD)/gls-vfd
GLS_VFD_RESULTS = $(PNR_VFD_DIR)/results/asap7/pundit_vfd/base
# Must match PVFD_GRIDS in flow/vfd/config.mk.
GLS_VFD_GRIDS ?= 16
GLS_VFD_FILES := flow/vfd/pvfd_gls_tb.sv
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gls-vfd

gls-vfd:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -d "$${FLOW_HOME}/platforms/asap7/verilog/stdcell" ]; then \
	  echo "FAIL gls-vfd: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@command -v $(IVERILOG) >/dev/null && command -v $(VVP) >/dev/null \
	  || { echo "FAIL gls-vfd: $(IVERILOG) or $(VVP) not found"; exit 1; }
	@mkdir -p $(GLS_VFD_DIR)
	@netlist=$(GLS_VFD_RESULTS)/1_synth.v; \
	[ -f "$$netlist" ] || netlist=$(GLS_VFD_RESULTS)/1_2_yosys.v; \
	if [ ! -f "$$netlist" ]; then \
	  echo "FAIL gls-vfd: no synthesized netlist in $(GLS_VFD_RESULTS)"; exit 1; fi; \
	echo "gls-vfd: netlist $$netlist"; \
	cells="$${FLOW_HOME}/platforms/asap7/verilog/stdcell"; \
	$(IVERILOG) -g2012 -o $(GLS_VFD_DIR)/gls.vvp -s pvfd_gls_tb -P pvfd_gls_tb.GRIDS=$(GLS_VFD_GRIDS) \
	    $$cells/*RVT*.v $$cells/empty.v "$$netlist" $(GLS_VFD_FILES) >$(GLS_VFD_DIR)/compile.log 2>&1 \
	  || { tail -20 $(GLS_VFD_DIR)/compile.log; echo "FAIL gls-vfd: Icarus could not compile the netlist"; exit 1; }; \
	$(VVP) -n $(GLS_VFD_DIR)/gls.vvp 2>&1 | tee $(GLS_VFD_DIR)/run.log \
	  || { echo "FAIL gls-vfd (log in $(GLS_VFD_DIR)/run.log)"; exit 1; }; \
	grep -qx 'PASS gls-vfd' $(GLS_VFD_DIR)/run.log || { echo "FAIL gls-vfd: the simulation did not pass"; exit 1; }

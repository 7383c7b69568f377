# pnr-norm: the stock OpenROAD flow scripts take pundit_norm to a routed ASAP7 layout in
# $(BUILD)/pnr-norm; gls-norm runs that run's synthesized netlist in Icarus (PNR_NORM_DIR
# names another run). Both run outside the per-landing checks, so neither is added to TESTS.
PNR_NORM_DIR ?= $(BUILD)/pnr-norm
PNR_NORM_CONFIG := $(CURDIR)/flow/norm/config.mk
GLS_NORM_DIR := $(BUILD)/gls-norm
GLS_NORM_RESULTS = $(PNR_NORM_DIR)/results/asap7/pundit_norm/base
# The vector file of the layout's parameter set (IN_DIGITS 32, OUT_DIGITS 16 in config.mk).
GLS_NORM_VECTORS := tests/cases/norm_d32_16.txt
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: pnr-norm gls-norm

# The flow ends with status 0 whatever its slack and DRC figures, so the verdict comes from
# flow/pnr_verdict.py, which reads them from the finished run.
pnr-norm:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-norm: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_NORM_DIR)
	@$(MAKE) -C $(PNR_NORM_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_NORM_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_NORM_DIR) \
	  || { echo "FAIL pnr-norm (logs in $(PNR_NORM_DIR)/logs)"; exit 1; }
	@python3 flow/pnr_verdict.py pnr-norm $(PNR_NORM_DIR) pundit_norm

# The flow's 1_synth.v, or 1_2_yosys.v where the flow writes the netlist under that name, on
# the platform's RVT standard-cell models; the testbench prints PASS gls-norm or FAIL gls-norm.
gls-norm:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -d "$${FLOW_HOME}/platforms/asap7/verilog/stdcell" ]; then \
	  echo "FAIL gls-norm: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@command -v $(IVERILOG) >/dev/null && command -v $(VVP) >/dev/null \
	  || { echo "FAIL gls-norm: $(IVERILOG) or $(VVP) not found"; exit 1; }
	@mkdir -p $(GLS_NORM_DIR)
	@netlist=$(GLS_NORM_RESULTS)/1_synth.v; \
	[ -f "$$netlist" ] || netlist=$(GLS_NORM_RESULTS)/1_2_yosys.v; \
	if [ ! -f "$$netlist" ]; then \
	  echo "FAIL gls-norm: no synthesized netlist in $(GLS_NORM_RESULTS)"; exit 1; fi; \
	echo "gls-norm: netlist $$netlist"; \
	cells="$${FLOW_HOME}/platforms/asap7/verilog/stdcell"; \
	$(IVERILOG) -g2012 -o $(GLS_NORM_DIR)/gls.vvp -s pnorm_gls_tb \
	    $$cells/*RVT*.v $$cells/empty.v "$$netlist" flow/norm/pnorm_gls_tb.sv \
	    >$(GLS_NORM_DIR)/compile.log 2>&1 \
	  || { tail -20 $(GLS_NORM_DIR)/compile.log; \
	    echo "FAIL gls-norm: Icarus could not compile the netlist"; exit 1; }; \
	$(VVP) -n $(GLS_NORM_DIR)/gls.vvp +vectors=$(GLS_NORM_VECTORS) >$(GLS_NORM_DIR)/run.log 2>&1; \
	cat $(GLS_NORM_DIR)/run.log; \
	grep -qx 'PASS gls-norm' $(GLS_NORM_DIR)/run.log \
	  || { grep -q '^FAIL gls-norm' $(GLS_NORM_DIR)/run.log \
	    || echo "FAIL gls-norm: the simulation did not finish (log in $(GLS_NORM_DIR)/run.log)"; \
	    exit 1; }

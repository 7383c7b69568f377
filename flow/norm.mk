# pnr-norm: the stock OpenROAD flow scripts take pundit_norm to a routed ASAP7 layout in
# $(BUILD)/pnr-norm. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_NORM_DIR := $(BUILD)/pnr-norm
PNR_NORM_CONFIG := $(CURDIR)/flow/norm/config.mk

.PHONY: pnr-norm

pnr-norm:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-norm: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_NORM_DIR)
	@$(MAKE) -C $(PNR_NORM_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_NORM_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_NORM_DIR) \
	  && echo "PASS pnr-norm (reports in $(PNR_NORM_DIR)/reports)" \
	  || { echo "FAIL pnr-norm (logs in $(PNR_NORM_DIR)/logs)"; exit 1; }

# pnr: the stock OpenROAD flow scripts take pundit_calc to a routed ASAP7 layout in
# build/pnr. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := $(CURDIR)/flow/asap7/config.mk

.PHONY: pnr

# The flow ends with status 0 whatever its slack and DRC figures, so the verdict comes from
# flow/pnr_verdict.py, which reads them from the finished run.
pnr:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_DIR)
	@$(MAKE) -C $(PNR_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	  || { echo "FAIL pnr (logs in $(PNR_DIR)/logs)"; exit 1; }
	@python3 flow/pnr_verdict.py pnr $(PNR_DIR) pundit_calc

# pnr-kam: the stock OpenROAD flow scripts take pundit_kam to a routed ASAP7 layout in
# $(BUILD)/pnr-kam. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_KAM_DIR := $(BUILD)/pnr-kam
PNR_KAM_CONFIG := $(CURDIR)/flow/kam/config.mk

.PHONY: pnr-kam

pnr-kam:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-kam: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_KAM_DIR)
	@$(MAKE) -C $(PNR_KAM_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_KAM_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_KAM_DIR) \
	  && echo "PASS pnr-kam (reports in $(PNR_KAM_DIR)/reports)" \
	  || { echo "FAIL pnr-kam (logs in $(PNR_KAM_DIR)/logs)"; exit 1; }

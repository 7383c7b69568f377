# pnr-drum: the stock OpenROAD flow scripts take pundit_drum to a routed ASAP7 layout in
# $(BUILD)/pnr-drum. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_DRUM_DIR := $(BUILD)/pnr-drum
PNR_DRUM_CONFIG := $(CURDIR)/flow/drum/config.mk

.PHONY: pnr-drum

pnr-drum:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-drum: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_DRUM_DIR)
	@$(MAKE) -C $(PNR_DRUM_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_DRUM_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_DRUM_DIR) \
	  && echo "PASS pnr-drum (reports in $(PNR_DRUM_DIR)/reports)" \
	  || { echo "FAIL pnr-drum (logs in $(PNR_DRUM_DIR)/logs)"; exit 1; }

# pnr-vfd: the stock OpenROAD flow scripts take pundit_vfd to a routed ASAP7 layout in
# $(BUILD)/pnr-vfd. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_VFD_DIR := $(BUILD)/pnr-vfd
PNR_VFD_CONFIG := $(CURDIR)/flow/vfd/config.mk

.PHONY: pnr-vfd

pnr-vfd:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-vfd: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_VFD_DIR)
	@$(MAKE) -C $(PNR_VFD_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_VFD_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_VFD_DIR) \
	  && echo "PASS pnr-vfd (reports in $(PNR_VFD_DIR)/reports)" \
	  || { echo "FAIL pnr-vfd (logs in $(PNR_VFD_DIR)/logs)"; exit 1; }

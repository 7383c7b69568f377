# pnr-boot: the stock OpenROAD flow scripts take pundit_boot to a routed ASAP7 layout in
# $(BUILD)/pnr-boot. Runs outside the per-landing checks, so it is not added to TESTS.
PNR_BOOT_DIR := $(BUILD)/pnr-boot
PNR_BOOT_CONFIG := $(CURDIR)/flow/boot/config.mk

.PHONY: pnr-boot

# The flow ends with status 0 whatever its slack and DRC figures, so the verdict comes from
# flow/pnr_verdict.py, which reads them from the finished run.
pnr-boot:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "FAIL pnr-boot: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_BOOT_DIR)
	@$(MAKE) -C $(PNR_BOOT_DIR) -f "$${FLOW_HOME}/Makefile" FLOW_HOME="$${FLOW_HOME}" \
	    DESIGN_CONFIG=$(PNR_BOOT_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_BOOT_DIR) \
	  || { echo "FAIL pnr-boot (logs in $(PNR_BOOT_DIR)/logs)"; exit 1; }
	@python3 flow/pnr_verdict.py pnr-boot $(PNR_BOOT_DIR) pundit_boot

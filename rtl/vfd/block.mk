# pundit_vfd: lint and elab at GRIDS 2, 12 and 16, the range's ends and the default. Read by
# the Makefile, which runs both under `make lint` and `make elab`.
VFD_TOP := pundit_vfd
VFD_GRIDS := 2 12 16
VFD_RTL_FILES := $(shell grep -v -e '^\s*\#' -e '^\s*$$' rtl/vfd/files.f)
# The block's bound checkers and the family's shared ones (the Wishbone front end's).
VFD_CHECKER_FILES := $(sort $(wildcard tests/common/checkers/*.sv tests/vfd/checkers/*.sv))

LINT_BLOCKS += lint-vfd
ELAB_BLOCKS += elab-vfd

.PHONY: lint-vfd elab-vfd

lint-vfd:
	@for g in $(VFD_GRIDS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl $(LINT_WAIVERS) --top-module $(VFD_TOP) -GGRIDS=$$g \
	    $(VFD_RTL_FILES) $(VFD_CHECKER_FILES) \
	    || { echo "FAIL lint-vfd GRIDS=$$g (verilator)"; exit 1; }; \
	  out=$$($(SLANG) --top $(VFD_TOP) -G GRIDS=$$g $(VFD_RTL_FILES) $(VFD_CHECKER_FILES) 2>&1) \
	    || { echo "$$out"; echo "FAIL lint-vfd GRIDS=$$g (slang)"; exit 1; }; \
	  if grep -q 'warning:' <<<"$$out"; then \
	    echo "$$out"; echo "FAIL lint-vfd GRIDS=$$g (slang warnings)"; exit 1; fi; \
	  echo "PASS lint-vfd GRIDS=$$g"; \
	done

# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net.
elab-vfd:
	@mkdir -p $(BUILD)/elab-vfd
	@for g in $(VFD_GRIDS); do \
	  $(YOSYS) -q -l $(BUILD)/elab-vfd/elab_$$g.log -p "read_slang --top $(VFD_TOP) -G GRIDS=$$g \
	    $(VFD_RTL_FILES); hierarchy -check -top $(VFD_TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert" \
	    >/dev/null 2>&1 \
	    && echo "PASS elab-vfd GRIDS=$$g" \
	    || { tail -20 $(BUILD)/elab-vfd/elab_$$g.log; echo "FAIL elab-vfd GRIDS=$$g"; exit 1; }; \
	done

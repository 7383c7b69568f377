# pundit_norm: lint and elab at the default parameters and at the two width corners, in
# the Makefile's style; the block's bound checkers join the lint when they exist.
NORM_TOP := pundit_norm
NORM_RTL_FILES := $(shell grep -v -e '^\s*\#' -e '^\s*$$' rtl/norm/files.f)
NORM_CHECKER_FILES := $(sort $(wildcard tests/norm/checkers/*.sv))
# IN_DIGITS/OUT_DIGITS; "default" leaves every parameter at the package's default.
NORM_PARAM_SETS := default 32/16 4/3

# One shell line that turns $$set into the tool's parameter flags and a readable label.
NORM_PARAMS = if [ "$$set" = default ]; then vflags=""; sflags=""; label="defaults"; else \
  vflags="-GIN_DIGITS=$${set%/*} -GOUT_DIGITS=$${set\#*/}"; \
  sflags="-G IN_DIGITS=$${set%/*} -G OUT_DIGITS=$${set\#*/}"; \
  label="IN_DIGITS=$${set%/*} OUT_DIGITS=$${set\#*/}"; fi

.PHONY: lint-norm elab-norm

lint-norm:
	@for set in $(NORM_PARAM_SETS); do \
	  $(NORM_PARAMS); \
	  $(VERILATOR) --lint-only -Wall -Irtl/norm $(LINT_WAIVERS) --top-module $(NORM_TOP) $$vflags \
	    $(NORM_RTL_FILES) $(NORM_CHECKER_FILES) \
	    && echo "PASS lint-norm verilator $$label" \
	    || { echo "FAIL lint-norm verilator $$label"; exit 1; }; \
	  out=$$($(SLANG) --top $(NORM_TOP) $$sflags $(NORM_RTL_FILES) $(NORM_CHECKER_FILES) 2>&1) \
	    || { echo "$$out"; echo "FAIL lint-norm slang $$label"; exit 1; }; \
	  if grep -q 'warning:' <<<"$$out"; then \
	    echo "$$out"; echo "FAIL lint-norm slang $$label (warnings)"; exit 1; fi; \
	  echo "PASS lint-norm slang $$label"; \
	done

# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net.
elab-norm:
	@mkdir -p $(BUILD)/elab
	@for set in $(NORM_PARAM_SETS); do \
	  $(NORM_PARAMS); \
	  log=$(BUILD)/elab/elab_norm_$${set/\//_}.log; \
	  $(YOSYS) -q -l $$log -p "read_slang --top $(NORM_TOP) $$sflags $(NORM_RTL_FILES); \
	    hierarchy -check -top $(NORM_TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert" \
	    >/dev/null 2>&1 \
	    && echo "PASS elab-norm $$label" \
	    || { tail -20 $$log; echo "FAIL elab-norm $$label"; exit 1; }; \
	done

LINT_BLOCKS += lint-norm
ELAB_BLOCKS += elab-norm

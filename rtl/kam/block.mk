# pundit_kam: lint and elab at WORDS 8, 32 and 64, the range's ends and the default. Read by
# the Makefile, which runs both under `make lint` and `make elab`.
KAM_TOP := pundit_kam
KAM_WORDS := 8 32 64
KAM_RTL_FILES := $(shell grep -v -e '^\s*\#' -e '^\s*$$' rtl/kam/files.f)
KAM_CHECKER_FILES := $(sort $(wildcard tests/kam/checkers/*.sv tests/common/checkers/*.sv))

LINT_BLOCKS += lint-kam
ELAB_BLOCKS += elab-kam

.PHONY: lint-kam elab-kam

lint-kam:
	@for w in $(KAM_WORDS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl $(LINT_WAIVERS) --top-module $(KAM_TOP) -GWORDS=$$w \
	    $(KAM_RTL_FILES) $(KAM_CHECKER_FILES) \
	    && echo "PASS lint-kam verilator WORDS=$$w" \
	    || { echo "FAIL lint-kam verilator WORDS=$$w"; exit 1; }; \
	  out=$$($(SLANG) --top $(KAM_TOP) -G WORDS=$$w $(KAM_RTL_FILES) $(KAM_CHECKER_FILES) 2>&1) \
	    || { echo "$$out"; echo "FAIL lint-kam slang WORDS=$$w"; exit 1; }; \
	  if grep -q 'warning:' <<<"$$out"; then \
	    echo "$$out"; echo "FAIL lint-kam slang WORDS=$$w (warnings)"; exit 1; fi; \
	  echo "PASS lint-kam slang WORDS=$$w"; \
	done

# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net.
elab-kam:
	@mkdir -p $(BUILD)/elab-kam
	@for w in $(KAM_WORDS); do \
	  $(YOSYS) -q -l $(BUILD)/elab-kam/elab_$$w.log -p "read_slang --top $(KAM_TOP) -G WORDS=$$w \
	    $(KAM_RTL_FILES); hierarchy -check -top $(KAM_TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert" \
	    >/dev/null 2>&1 \
	    && echo "PASS elab-kam WORDS=$$w" \
	    || { tail -20 $(BUILD)/elab-kam/elab_$$w.log; echo "FAIL elab-kam WORDS=$$w"; exit 1; }; \
	done

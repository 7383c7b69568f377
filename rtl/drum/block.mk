# pundit_drum: lint and elab at COLUMNS 1, 16 and 24, the range's ends and the default. Read
# by the Makefile, which runs both under `make lint` and `make elab`.
DRUM_TOP := pundit_drum
DRUM_COLUMNS := 1 16 24
DRUM_RTL_FILES := $(shell grep -v -e '^\s*\#' -e '^\s*$$' rtl/drum/files.f)
DRUM_CHECKER_FILES := $(sort $(wildcard tests/drum/checkers/*.sv tests/common/checkers/*.sv))

LINT_BLOCKS += lint-drum
ELAB_BLOCKS += elab-drum

.PHONY: lint-drum elab-drum

lint-drum:
	@for c in $(DRUM_COLUMNS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl $(LINT_WAIVERS) --top-module $(DRUM_TOP) -GCOLUMNS=$$c \
	    $(DRUM_RTL_FILES) $(DRUM_CHECKER_FILES) \
	    && echo "PASS lint-drum verilator COLUMNS=$$c" \
	    || { echo "FAIL lint-drum verilator COLUMNS=$$c"; exit 1; }; \
	  out=$$($(SLANG) --top $(DRUM_TOP) -G COLUMNS=$$c $(DRUM_RTL_FILES) $(DRUM_CHECKER_FILES) 2>&1) \
	    || { echo "$$out"; echo "FAIL lint-drum slang COLUMNS=$$c"; exit 1; }; \
	  if grep -q 'warning:' <<<"$$out"; then \
	    echo "$$out"; echo "FAIL lint-drum slang COLUMNS=$$c (warnings)"; exit 1; fi; \
	  echo "PASS lint-drum slang COLUMNS=$$c"; \
	done

# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net.
elab-drum:
	@mkdir -p $(BUILD)/elab-drum
	@for c in $(DRUM_COLUMNS); do \
	  $(YOSYS) -q -l $(BUILD)/elab-drum/elab_$$c.log -p "read_slang --top $(DRUM_TOP) -G COLUMNS=$$c \
	    $(DRUM_RTL_FILES); hierarchy -check -top $(DRUM_TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert" \
	    >/dev/null 2>&1 \
	    && echo "PASS elab-drum COLUMNS=$$c" \
	    || { tail -20 $(BUILD)/elab-drum/elab_$$c.log; echo "FAIL elab-drum COLUMNS=$$c"; exit 1; }; \
	done

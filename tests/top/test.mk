# Top-level tests: one Verilator binary per DIGITS with every bound checker, running every
# registered top-level test, and the check that the micro-program images match their sources.
TESTS += test-top

TOP_WIDTHS := 3 12 16
TOP_SCAN_DIV := 40
TOP_BUILD := $(BUILD)/top
# Sources with a main() of their own are other binaries, not top-level tests.
TOP_CPP_ALL := $(sort $(wildcard tests/top/*.cpp tests/model/*.cpp tests/random/*.cpp \
  tests/scan/top_*.cpp))
TOP_CPP := $(abspath $(filter tests/top/main.cpp,$(TOP_CPP_ALL)) \
  $(if $(TOP_CPP_ALL),$(shell grep -L -E '^int main' $(filter-out tests/top/main.cpp,$(TOP_CPP_ALL)))))
TOP_HEADERS := $(sort $(wildcard tests/top/*.h tests/model/*.h tests/random/*.h tests/scan/*.h))
TOP_BINS := $(foreach w,$(TOP_WIDTHS),$(TOP_BUILD)/d$(w)/Vpundit_calc)

$(TOP_BUILD)/d%/Vpundit_calc: $(RTL_FILES) $(CHECKER_FILES) $(TOP_CPP) $(TOP_HEADERS) tests/top/test.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module $(TOP) -GDIGITS=$* -GSCAN_DIV=$(TOP_SCAN_DIV) \
	  -Mdir $(@D) -o Vpundit_calc \
	  -CFLAGS "-DPCALC_DIGITS=$* -I$(CURDIR)/tests/top -I$(CURDIR)/tests/model" \
	  $(RTL_FILES) $(CHECKER_FILES) $(TOP_CPP) >$(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; echo "FAIL top.build DIGITS=$*"; exit 1; }

.PHONY: top-build
top-build: $(TOP_BINS)

test-top: $(TOP_BINS)
	@status=0; \
	python3 ucode/pcalc_asm.py --check || status=1; \
	for w in $(TOP_WIDTHS); do \
	  $(TOP_BUILD)/d$$w/Vpundit_calc $(VERILATOR_RUN_FLAGS) || status=1; \
	done; \
	exit $$status

# Scan tick, keypad and display unit tests (one Verilator bench, one run per test with its
# named seed) and the SCAN_DIV range checks on the top level.
SCAN_BUILD := $(BUILD)/scan
SCAN_RTL := rtl/pcalc_pkg.sv rtl/pcalc_tick_if.sv rtl/pcalc_key_if.sv rtl/pcalc_disp_if.sv \
  rtl/pcalc_scan_tick.sv rtl/pcalc_sync2.sv rtl/pcalc_keypad.sv rtl/pcalc_display.sv
SCAN_BENCH_SV := tests/scan/pcalc_scan_tick_tb.sv tests/scan/pcalc_keypad_tb.sv \
  tests/scan/pcalc_display_tb.sv tests/scan/pcalc_scan_chain_tb.sv tests/scan/pcalc_scan_bench.sv
SCAN_CHECKERS := tests/checkers/pcalc_scan_tick_checker.sv tests/checkers/pcalc_keypad_checker.sv \
  tests/checkers/pcalc_display_checker.sv tests/checkers/pcalc_scan_bind.sv
SCAN_CPP := tests/scan/scan_unit_tests.cpp tests/model/scan_model.cpp \
  tests/model/keypad_plant.cpp tests/model/display_capture.cpp
SCAN_BENCH := $(SCAN_BUILD)/bench/Vpcalc_scan_bench
SCAN_UNIT_TESTS := tick_div16 tick_div40 tick_div3686 tick_div400000 tick_div1048575 \
  keypad_every_key keypad_accept_timing keypad_hold_long keypad_release_tick60 \
  keypad_bounce_short keypad_bounce_then_hold keypad_two_keys keypad_register keypad_discard \
  keypad_default_div display_timing display_write_boundary display_codes \
  display_default_div reset_in_operation random_start_amber random_start_birch \
  random_start_cedar
# SCAN_DIV values that must elaborate and that must be refused ($fatal) at the top level.
SCAN_DIV_LEGAL := 16 1048575
SCAN_DIV_ILLEGAL := 15 1048576

TESTS += test-scan

test-scan:
	@mkdir -p $(SCAN_BUILD)
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) --Mdir $(SCAN_BUILD)/bench --top-module pcalc_scan_bench \
	    -CFLAGS -I$(CURDIR)/tests/model -o Vpcalc_scan_bench \
	    $(SCAN_RTL) $(SCAN_BENCH_SV) $(SCAN_CHECKERS) $(SCAN_CPP) \
	    >$(SCAN_BUILD)/bench_build.log 2>&1 \
	  || { tail -30 $(SCAN_BUILD)/bench_build.log; echo "FAIL scan.build"; exit 1; }
	@status=0; \
	for t in $(SCAN_UNIT_TESTS); do \
	  $(SCAN_BENCH) --test $$t $(VERILATOR_RUN_FLAGS) || status=1; \
	done; \
	for d in $(SCAN_DIV_LEGAL); do \
	  out=$$($(VERILATOR) --lint-only -Wno-fatal -Irtl --top-module $(TOP) -GSCAN_DIV=$$d \
	    $(RTL_FILES) 2>&1) && rc=0 || rc=$$?; \
	  if [ $$rc -eq 0 ] && ! grep -q USERFATAL <<<"$$out" \
	      && $(SLANG) --top $(TOP) -G SCAN_DIV=$$d $(RTL_FILES) >/dev/null 2>&1; then \
	    echo "PASS scan.scan_div_legal SCAN_DIV=$$d elaborates (verilator, slang)"; \
	  else echo "$$out" | tail -5; echo "FAIL scan.scan_div_legal SCAN_DIV=$$d does not elaborate"; status=1; fi; \
	done; \
	for d in $(SCAN_DIV_ILLEGAL); do \
	  out=$$($(VERILATOR) --lint-only -Irtl --top-module $(TOP) -GSCAN_DIV=$$d $(RTL_FILES) 2>&1) \
	    && rc=0 || rc=$$?; \
	  sout=$$($(SLANG) --top $(TOP) -G SCAN_DIV=$$d $(RTL_FILES) 2>&1) && src=0 || src=$$?; \
	  if [ $$rc -ne 0 ] && grep -q USERFATAL <<<"$$out" && [ $$src -ne 0 ] && grep -q 'fatal' <<<"$$sout"; then \
	    echo "PASS scan.scan_div_refused SCAN_DIV=$$d refused by \$$fatal (verilator, slang)"; \
	  else echo "$$out" | tail -5; echo "$$sout" | tail -5; \
	    echo "FAIL scan.scan_div_refused SCAN_DIV=$$d not refused by \$$fatal at elaboration"; status=1; fi; \
	done; \
	exit $$status

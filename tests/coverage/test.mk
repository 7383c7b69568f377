# coverage: the top-level, arithmetic and scan tests rebuilt with Verilator's line, branch
# and cover-property instrumentation, run as in `make test`, merged with verilator_coverage
# and judged by cov_report.py (90% of RTL lines and branches, every file of rtl/files.f
# covered or declared point-free, every cover point labelled and hit, every expected run passed).
COV_BUILD := $(BUILD)/coverage
COV_WIDTHS := 3 12 16
COV_FLAGS := --coverage-line --coverage-user
COV_CHECKERS = $(CHECKER_FILES)
COV_LINE_MIN := 90
COV_BRANCH_MIN := 90
# Two builds at a time, each with the test flags' -j 4: eight compiler jobs at most.
COV_JOBS := 2
COV_BUILDS := $(foreach w,$(COV_WIDTHS),cov-build-top-$(w) cov-build-alu-$(w)) cov-build-scan
COV_RUNS := $(foreach w,$(COV_WIDTHS),cov-run-top-$(w) cov-run-alu-$(w)) cov-run-scan
# The runs whose exit codes the report requires: a run missing from runs/ fails it.
COV_EXPECTED_RUNS = $(foreach w,$(COV_WIDTHS),top_d$(w) alu_d$(w)) $(addprefix scan_,$(SCAN_UNIT_TESTS))

.PHONY: coverage $(COV_BUILDS) $(COV_RUNS)

coverage:
	@rm -rf $(COV_BUILD)/dat $(COV_BUILD)/runs $(COV_BUILD)/annotated
	@mkdir -p $(COV_BUILD)/dat $(COV_BUILD)/runs
	@$(MAKE) --no-print-directory -j $(COV_JOBS) $(COV_BUILDS) \
	  || { echo "FAIL coverage: a coverage build failed"; exit 1; }
	@$(MAKE) --no-print-directory -j $(COV_JOBS) $(COV_RUNS)
	@dats=$$(find $(COV_BUILD)/dat -name '*.dat' | sort); \
	if [ -z "$$dats" ]; then echo "FAIL coverage: no coverage data was written"; exit 1; fi; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $$dats >$(COV_BUILD)/merge.log 2>&1 \
	  && verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat \
	    >>$(COV_BUILD)/merge.log 2>&1 \
	  && verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat \
	    >>$(COV_BUILD)/merge.log 2>&1 \
	  || { tail -20 $(COV_BUILD)/merge.log; echo "FAIL coverage: verilator_coverage failed"; exit 1; }
	@python3 tests/coverage/cov_report.py --dat $(COV_BUILD)/merged.dat \
	  --info $(COV_BUILD)/merged.info --exclusions tests/coverage/exclusions.txt \
	  --cover-source tests/checkers/pcalc_cover_points.sv --runs $(COV_BUILD)/runs \
	  --files rtl/files.f --expected-runs "$(COV_EXPECTED_RUNS)" \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) \
	  --report $(COV_BUILD)/report.txt

# Builds: the same sources and flags as tests/top, tests/alu and tests/scan, plus coverage.
$(foreach w,$(COV_WIDTHS),cov-build-top-$(w)): cov-build-top-%:
	@mkdir -p $(COV_BUILD)/top_d$*
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(COV_FLAGS) --top-module $(TOP) -GDIGITS=$* \
	  -GSCAN_DIV=$(TOP_SCAN_DIV) -Mdir $(COV_BUILD)/top_d$* -o Vpundit_calc \
	  -CFLAGS "-DPCALC_DIGITS=$* -I$(CURDIR)/tests/top -I$(CURDIR)/tests/model" \
	  $(RTL_FILES) $(COV_CHECKERS) $(TOP_CPP) >$(COV_BUILD)/top_d$*/build.log 2>&1 \
	  || { tail -30 $(COV_BUILD)/top_d$*/build.log; echo "FAIL coverage.build top DIGITS=$*"; exit 1; }

$(foreach w,$(COV_WIDTHS),cov-build-alu-$(w)): cov-build-alu-%:
	@mkdir -p $(COV_BUILD)/alu_d$*
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(COV_FLAGS) --top-module pcalc_alu -GDIGITS=$* \
	  -Mdir $(COV_BUILD)/alu_d$* -o Vpcalc_alu -CFLAGS "-DTB_DIGITS=$* -I$(CURDIR)/tests/model" \
	  $(ALU_RTL_FILES) $(ALU_CHECKER_FILES) $(ALU_TB_FILES) >$(COV_BUILD)/alu_d$*/build.log 2>&1 \
	  || { tail -30 $(COV_BUILD)/alu_d$*/build.log; echo "FAIL coverage.build alu DIGITS=$*"; exit 1; }

cov-build-scan:
	@mkdir -p $(COV_BUILD)/scan
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(COV_FLAGS) --Mdir $(COV_BUILD)/scan \
	  --top-module pcalc_scan_bench -CFLAGS -I$(CURDIR)/tests/model -o Vpcalc_scan_bench \
	  $(SCAN_RTL) $(SCAN_BENCH_SV) $(SCAN_CHECKERS) $(SCAN_CPP) >$(COV_BUILD)/scan/build.log 2>&1 \
	  || { tail -30 $(COV_BUILD)/scan/build.log; echo "FAIL coverage.build scan"; exit 1; }

# Runs: as in `make test`; each leaves its log and exit code in runs/ for the report, which
# fails the target when a test failed.
$(foreach w,$(COV_WIDTHS),cov-run-top-$(w)): cov-run-top-%:
	@$(COV_BUILD)/top_d$*/Vpundit_calc $(VERILATOR_RUN_FLAGS) \
	  +verilator+coverage+file+$(COV_BUILD)/dat/top_d$* >$(COV_BUILD)/runs/top_d$*.log 2>&1 \
	  && echo 0 >$(COV_BUILD)/runs/top_d$*.rc || echo $$? >$(COV_BUILD)/runs/top_d$*.rc

$(foreach w,$(COV_WIDTHS),cov-run-alu-$(w)): cov-run-alu-%:
	@$(COV_BUILD)/alu_d$*/Vpcalc_alu $(VERILATOR_RUN_FLAGS) +verilator+seed+$(ALU_VERILATOR_SEED) \
	  +vectors=tests/cases/alu_vectors_d$*.txt +verilator+coverage+file+$(COV_BUILD)/dat/alu_d$*.dat \
	  >$(COV_BUILD)/runs/alu_d$*.log 2>&1 \
	  && echo 0 >$(COV_BUILD)/runs/alu_d$*.rc || echo $$? >$(COV_BUILD)/runs/alu_d$*.rc

cov-run-scan:
	@for t in $(SCAN_UNIT_TESTS); do \
	  $(COV_BUILD)/scan/Vpcalc_scan_bench --test $$t $(VERILATOR_RUN_FLAGS) \
	    +verilator+coverage+file+$(COV_BUILD)/dat/scan_$$t.dat >$(COV_BUILD)/runs/scan_$$t.log 2>&1 \
	    && echo 0 >$(COV_BUILD)/runs/scan_$$t.rc || echo $$? >$(COV_BUILD)/runs/scan_$$t.rc; \
	done

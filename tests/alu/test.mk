# test-alu: pcalc_alu unit test at DIGITS 3, 12 and 16 with its bound checker, after the
# vector files are checked against their generator.
ALU_WIDTHS := 3 12 16
ALU_RTL_FILES := $(filter rtl/pcalc_pkg.sv rtl/pcalc_alu%.sv,$(RTL_FILES))
ALU_CHECKER_FILES := tests/checkers/pcalc_alu_checker.sv tests/checkers/pcalc_alu_bind.sv \
  tests/checkers/pcalc_alu_ripple_ref.sv tests/checkers/pcalc_alu_ref_checker.sv \
  tests/checkers/pcalc_alu_ref_bind.sv
ALU_TB_FILES := tests/alu/tb_alu.cpp tests/model/alu_model.cpp
ALU_BUILD := $(BUILD)/alu
# Named run-time seed for Verilator's random initial state.
ALU_VERILATOR_SEED := 1218

TESTS += test-alu

test-alu:
	@failed=0; \
	python3 tests/cases/gen_alu_vectors.py --check || failed=1; \
	for w in $(ALU_WIDTHS); do \
	  dir=$(ALU_BUILD)/d$$w; mkdir -p $$dir; \
	  if ! $(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module pcalc_alu -GDIGITS=$$w \
	      -Mdir $$dir -o Vpcalc_alu -CFLAGS "-DTB_DIGITS=$$w -I$(CURDIR)/tests/model" \
	      $(ALU_RTL_FILES) $(ALU_CHECKER_FILES) $(ALU_TB_FILES) >$$dir/build.log 2>&1; then \
	    tail -20 $$dir/build.log; echo "FAIL alu DIGITS=$$w: build failed"; failed=1; continue; \
	  fi; \
	  $$dir/Vpcalc_alu $(VERILATOR_RUN_FLAGS) +verilator+seed+$(ALU_VERILATOR_SEED) \
	      +vectors=tests/cases/alu_vectors_d$$w.txt >$$dir/run.log 2>&1 && rc=0 || rc=$$?; \
	  grep -v -e '^PASS alu' -e '^FAIL alu' $$dir/run.log | head -20 || true; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS alu DIGITS=$$w" $$dir/run.log; then \
	    grep "^PASS alu DIGITS=$$w" $$dir/run.log; \
	  else \
	    grep "^FAIL alu DIGITS=$$w" $$dir/run.log || echo "FAIL alu DIGITS=$$w: exit code $$rc"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# alu-depth: logic depth of pcalc_alu after generic synthesis, in two-input gates and muxes,
# at DIGITS=16, 12 and 3. A gate count on the longest path, not a timed ASAP7 path.
ALU_DEPTH_DIR := $(BUILD)/alu_depth
ALU_DEPTH_FILES := $(filter rtl/pcalc_pkg.sv rtl/pcalc_alu%.sv,$(RTL_FILES))
ALU_DEPTH_WIDTHS := 16 12 3
ALU_DEPTH_GATES := AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX

.PHONY: alu-depth

alu-depth:
	@mkdir -p $(ALU_DEPTH_DIR)
	@for w in $(ALU_DEPTH_WIDTHS); do \
	  log=$(ALU_DEPTH_DIR)/alu_depth_$$w.log; \
	  rm -f $$log; \
	  $(YOSYS) -q -l $$log -p "read_slang --top pcalc_alu -G DIGITS=$$w $(ALU_DEPTH_FILES); \
	    synth -flatten -top pcalc_alu; abc -g $(ALU_DEPTH_GATES); ltp -noff" >/dev/null 2>&1 \
	    || { tail -20 $$log; echo "FAIL alu-depth DIGITS=$$w: synthesis failed"; exit 1; }; \
	  depth=$$(sed -n 's/^Longest topological path in pcalc_alu (length=\([0-9][0-9]*\)):.*/\1/p' \
	    $$log 2>/dev/null || true); \
	  if [ -z "$$depth" ]; then echo "FAIL alu-depth DIGITS=$$w: no longest-path figure in $$log"; exit 1; fi; \
	  echo "alu-depth DIGITS=$$w: $$depth gates on the longest path"; \
	done

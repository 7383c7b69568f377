# formal: SymbiYosys proofs of the Wishbone slave, sequencer, arithmetic unit, execute stage
# with register file, keypad, display and scan tick: one sby task per property, abc pdr (unbounded).
FORMAL_BUILD := $(BUILD)/formal
# One sby file per unit; every one in this folder runs.
FORMAL_UNITS := $(sort $(basename $(notdir $(wildcard tests/formal/*.sby))))
FORMAL_JOBS := 4
SBY ?= sby

.PHONY: formal

# sby reads the [files] paths from its working directory, so it runs in tests/formal; old
# work folders go first, so a result is never one left from an earlier run.
# Each task's status file holds PASS, FAIL, UNKNOWN, TIMEOUT or ERROR; only PASS passes, and
# a task with no status file (the tool failed to start it) fails.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for unit in $(FORMAL_UNITS); do \
	  rm -rf $(FORMAL_BUILD)/$${unit}_*; \
	  ( cd tests/formal && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(abspath $(FORMAL_BUILD))/$$unit \
	    $$unit.sby ) >$(FORMAL_BUILD)/$$unit.log 2>&1 || true; \
	  tasks=$$($(SBY) --dumptasks tests/formal/$$unit.sby 2>/dev/null) \
	    || { echo "FAIL formal.$$unit: cannot list its tasks"; status=1; continue; }; \
	  for task in $$tasks; do \
	    dir=$(FORMAL_BUILD)/$${unit}_$$task; \
	    result=$$(head -1 $$dir/status 2>/dev/null || true); result=$${result%% *}; \
	    if [ "$$result" = PASS ]; then \
	      echo "PASS formal.$$unit.$$task (abc pdr, unbounded)"; \
	    else \
	      grep -h -m 3 -e 'failed assertion' -e 'ERROR' $$dir/logfile.txt 2>/dev/null || true; \
	      echo "FAIL formal.$$unit.$$task ($${result:-no result}; see $$dir/logfile.txt)"; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

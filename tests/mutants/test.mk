# mutants: 30 one-line RTL faults of tests/mutants/mutants.tsv, each applied to a copy of the
# tree in $(BUILD)/mutants/<id>/ and run against the test named for it. Not part of `test`.
MUTANTS_BUILD := $(BUILD)/mutants

.PHONY: mutants

mutants:
	@mkdir -p $(MUTANTS_BUILD)
	@python3 tests/mutants/run_mutants.py --work $(MUTANTS_BUILD)

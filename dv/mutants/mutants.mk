# Mutant targets

.PHONY: mutants

# Deliberate one-line faults, each on a copy of rtl/, must fail their test.
# A mutant is killed by its first error, so a top-level test stops there.
mutants:
	ERROR_LIMIT=1 dv/mutants/run.sh dv/mutants/mutants.tsv $(BUILD)/mutants

# Mutant targets

.PHONY: mutants

# Deliberate one-line faults, each on a copy of rtl/, must fail their test
mutants:
	dv/mutants/run.sh dv/mutants/mutants.tsv $(BUILD)/mutants

# Testbench targets

UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/files.f)))
UNITS := $(notdir $(patsubst %/,%,$(UNIT_DIRS)))

.PHONY: test test-units test-top probes $(addprefix unit-,$(UNITS))

test: test-units test-top

test-units: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	@echo "test: unit $*"
	dv/run_list.sh $* tb_$* dv/unit/$*/files.f dv/unit/$*/runs.list $(BUILD)/unit-$*

test-top:
	@echo "test: top level"
	dv/run_list.sh top cz_tb_top dv/tb/files.f dv/tests/cases/top.list $(BUILD)/top

# One top-level test by name, for example make test-top-random_mix
test-top-%:
	@echo "test: top level, $*"
	ONLY="+CZ_TEST=$* " dv/run_list.sh top cz_tb_top dv/tb/files.f dv/tests/cases/top.list $(BUILD)/top

# Coverage of the RTL over the whole regression. The regression's own runs
# collect it, so CI runs make coverage in place of make test.
COVERAGE ?= 0
export COVERAGE

# The maximum build is run but not instrumented. Its coverage build is about
# 166 MB of C++, which would make it the longest compile of the regression.
COVERAGE_PLAIN_BUILDS ?= $(strip $(call build_params,max))
export COVERAGE_PLAIN_BUILDS

.PHONY: coverage coverage-report

coverage:
	rm -rf $(BUILD)/*/coverage $(BUILD)/coverage.dat $(BUILD)/coverage.info $(BUILD)/coverage_annotated
	$(MAKE) test COVERAGE=1
	$(MAKE) coverage-report

coverage-report:
	@echo "coverage: lines, branches and cover points of the regression"
	dv/coverage_report.py $(BUILD) --files rtl/cz_acl.f --waivers dv/coverage_waivers.txt --plan doc/test_plan.rst

# Deliberate faults, each on a copy of rtl/, must stop their test on one of
# the assertions named for them
probes:
	@echo "probes: bound checker assertions against planted faults"
	dv/checkers/run_probes.sh dv/checkers/probes.tsv $(BUILD)/probes

# Chenzhou-ACL build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
RTL_FILES := $(shell cat rtl/cz_acl.f)

# Shipped builds: name, then TREES LEAVES SLOTS OVERFLOW
BUILD_default := 4 512 16 128
BUILD_min := 2 64 8 32
BUILD_max := 8 4096 32 256
BUILDS := default min max

build_params = -GTREES=$(word 1,$(BUILD_$(1))) -GLEAVES=$(word 2,$(BUILD_$(1))) \
  -GSLOTS=$(word 3,$(BUILD_$(1))) -GOVERFLOW=$(word 4,$(BUILD_$(1)))

VERILATOR_FLAGS := -Wall --assert -Wno-fatal --timing -j $(JOBS) lint/verilator.vlt
VERILATOR_BUILD_FLAGS := -O2 --x-assign unique --x-initial unique -CFLAGS -O1

.PHONY: all ci lint elab test model synth pnr clean

all: lint elab test

# The per-landing checks. The five targets share no files, so they start
# together and keep every core busy while one of them waits on its longest
# build or run. The longest, coverage and mutants, start first.
CI_TARGETS := coverage mutants formal elab lint

# Run coverage and mutants at a lower priority. Two ring fetch proofs carry
# a wall-clock limit of ten minutes, and on two cores they time out when
# they share the cores evenly with the builds.
CI_NICE := coverage mutants
CI_SLOTS := $(shell echo $$(( $(words $(CI_TARGETS)) + $(JOBS) )))

.PHONY: $(addprefix ci-,$(CI_TARGETS))

ci:
	$(MAKE) -k -j$(CI_SLOTS) $(addprefix ci-,$(CI_TARGETS)) JOBS=$(JOBS)

$(addprefix ci-,$(CI_TARGETS)): ci-%:
	@echo "ci: $* starting"
	@TIMEFORMAT="ci: $* took %R s, CPU %U s user %S s system"; time $(if $(filter $*,$(CI_NICE)),nice -n 10) $(MAKE) $* \
	  || { echo "ci: $* FAILED"; exit 1; }

clean:
	rm -rf $(BUILD)

include dv/dv.mk
include syn/syn.mk
include model/model.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# Format the RTL with Verible. The two RAM wrappers carry preprocessor
# branches inside generate blocks, which Verible cannot parse, so they are
# formatted by hand to the same rules.
FORMAT_FLAGS := --column_limit=120 --indentation_spaces=2 \
  --port_declarations_indentation=indent --formal_parameters_indentation=indent \
  --named_port_indentation=indent --named_parameter_indentation=indent \
  --port_declarations_alignment=align --named_port_alignment=align \
  --formal_parameters_alignment=align --named_parameter_alignment=align \
  --module_net_variable_alignment=align --assignment_statement_alignment=preserve \
  --struct_union_members_alignment=align --enum_assignment_statement_alignment=align \
  --case_items_alignment=align
FORMAT_FILES := $(filter-out rtl/cz_ram_1p.sv rtl/cz_ram_1r1w.sv,$(RTL_FILES))

.PHONY: format
format:
	verible-verilog-format --inplace $(FORMAT_FLAGS) $(FORMAT_FILES)

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "lint: verilator -Wall, build $*"
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt $(call build_params,$*) --top-module cz_acl_top $(RTL_FILES)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "lint: slang, build $*"
	slang --max-constexpr-steps 100000000 --top cz_acl_top $(subst -G,-G ,$(call build_params,$*)) $(RTL_FILES)

# Elaborate with Yosys and check for latches, loops and bad drivers. The
# maximum build takes Yosys over a quarter of an hour, so CI elaborates the
# default and minimum builds and make elab-max runs the third one.
ELAB_BUILDS := default min

elab: $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: yosys read_slang, build $*"
	@mkdir -p $(BUILD)/elab-$*
	ELAB_WORK=$(BUILD)/elab-$* TMPDIR=/tmp yosys -q -l $(BUILD)/elab-$*/yosys.log -c syn/elab.tcl -- $* $(BUILD_$*) $(RTL_FILES)

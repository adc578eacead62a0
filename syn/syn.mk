# Synthesis and place and route through OpenROAD-flow-scripts (outside CI)
#
# The whole design is past 40,000 cells even at the minimum build, because the
# rule directory, the action tables, the counter banks and the free list are
# sized by the rule count and not by TREES, LEAVES, SLOTS or OVERFLOW. It is
# therefore synthesized and laid out unit by unit, from one config and SDC.
#
#   make synth   synthesizes every unit of PNR_UNITS and the top's own logic
#                at the default build, links them into one netlist and times
#                it at the slow corner (make synth-top, below)
#   make pnr     lays out every unit of PNR_UNITS at the minimum build (TREES
#                2, LEAVES 64, SLOTS 8, OVERFLOW 32), checks each layout,
#                runs the gate-level checks and checks that no logic is left
#                outside the layout tops
#
# Each fails when a check fails. make pnr runs several layouts at once, as
# many as their memory figures fit in PNR_MEMORY_BUDGET GB, which defaults
# to the machine's memory less 2 GB (make pnr-release, below). Lower the
# budget when other jobs share the machine. Pick one top, another build or a
# stage with, for example:
#
#   make synth SYNTH_TOP=cz_overflow_group SYNTH_BUILD=max
#   make synth-top SYNTH_BUILD=min
#   make pnr PNR_TOP=cz_regs PNR_STAGE=grt
#   make pnr PNR_MEMORY_BUDGET=12
#   make pnr-release PNR_UNITS="cz_regs cz_tree_index" PNR_JOBS=1

ORFS_MAKEFILE = $(FLOW_HOME)/Makefile
SYN_CONFIG = $(abspath syn/config.mk)
SYN_ROOT = $(abspath .)

SYNTH_TOP ?=
SYNTH_BUILD ?= default
PNR_TOP ?=
PNR_BUILD ?= min
SYNTH_DIR ?= $(abspath $(BUILD))/synth
PNR_DIR ?= $(abspath $(BUILD))/pnr

# Layout tops of the release, smallest first. cz_priority_tree is the
# overflow array's reduction across its entry groups, one lane of it. A
# bucket match lane is laid out as its two parts, one bank group of two slot
# banks and the lane control, a lane's hit counters as the bank logic and
# one RAM group of 1,024 counters, the ring fetch as its completion writer
# and descriptor reader, and the update engine as its front end, placement,
# back end and re-cut sequencer. The counter group takes no build
# parameter, and its defaults are the size the counters use.
PNR_UNITS = cz_key_intake cz_tree_index cz_priority_tree cz_hit_counter_host cz_bucket_bank_group cz_overflow_group \
  cz_bucket_control cz_completion_writer cz_descriptor_reader cz_regs cz_result_resolver \
  cz_epoch_ctrl cz_update_front cz_placement cz_update_back cz_update_recut cz_hit_counter_bank \
  cz_hit_counter_group cz_bucket_shared cz_acl_control
PNR_CHECK_TOPS ?= $(PNR_UNITS)

# Memory of each top in GB (millions of KiB) for make pnr-release, its peak
# in Implementation, Layout results, rounded up, plus 1 GB
PNR_MEMORY_cz_key_intake = 4
PNR_MEMORY_cz_tree_index = 8
PNR_MEMORY_cz_priority_tree = 4
PNR_MEMORY_cz_bucket_bank_group = 16
PNR_MEMORY_cz_overflow_group = 13
PNR_MEMORY_cz_bucket_control = 12
PNR_MEMORY_cz_completion_writer = 8
PNR_MEMORY_cz_descriptor_reader = 20
PNR_MEMORY_cz_regs = 6
PNR_MEMORY_cz_result_resolver = 16
PNR_MEMORY_cz_epoch_ctrl = 21
PNR_MEMORY_cz_update_front = 19
PNR_MEMORY_cz_placement = 15
PNR_MEMORY_cz_update_back = 21
PNR_MEMORY_cz_update_recut = 10
PNR_MEMORY_cz_hit_counter_bank = 7
PNR_MEMORY_cz_hit_counter_group = 8

# No layout of these three has been measured. The host side of the hit
# counters is small and the block control about ten cells, so both take
# about the figure of the key intake.
PNR_MEMORY_cz_hit_counter_host = 4
PNR_MEMORY_cz_acl_control = 3

# The shared bucket unit's router was still growing past 16.7 GB when it was
# killed in the earlier 196 um die. Its 112 um die should need far less, but
# it keeps nearly the earlier figure until a run measures it.
PNR_MEMORY_cz_bucket_shared = 18

# Build parameters each top takes, by position in BUILD_<name>
PARAMETER_INDEX_TREES = 1
PARAMETER_INDEX_LEAVES = 2
PARAMETER_INDEX_SLOTS = 3
PARAMETER_INDEX_OVERFLOW = 4
TOP_PARAMETERS_cz_acl_top = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_bucket_match = LEAVES SLOTS
TOP_PARAMETERS_cz_bucket_control = LEAVES SLOTS
TOP_PARAMETERS_cz_bucket_shared = LEAVES SLOTS
TOP_PARAMETERS_cz_bucket_bank_group = LEAVES
TOP_PARAMETERS_cz_overflow_array = OVERFLOW
TOP_PARAMETERS_cz_result_resolver = TREES
TOP_PARAMETERS_cz_tree_index = TREES LEAVES
TOP_PARAMETERS_cz_update_engine = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_update_front = TREES LEAVES
TOP_PARAMETERS_cz_update_back = TREES SLOTS OVERFLOW
TOP_PARAMETERS_cz_epoch_ctrl = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_regs = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_placement = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_update_recut = TREES LEAVES SLOTS
TOP_PARAMETERS_cz_acl_control = TREES
LAYOUT_TOPS = $(PNR_UNITS)
SYNTH_TOPS = $(LAYOUT_TOPS) cz_bucket_match cz_overflow_array cz_update_engine cz_hit_counters cz_ring_fetch

# The overflow reduction takes one input per group of eight entries and
# reaches the resolve stage six cycles after the group trees
build_overflow = $(word $(PARAMETER_INDEX_OVERFLOW),$(BUILD_$(1)))
TOP_EXTRA_cz_priority_tree = INPUTS $(shell echo $$(($(call build_overflow,$(1)) / 8))) LATENCY 6

# Name and value pairs for top $(1) at build $(2)
top_params = $(foreach name,$(TOP_PARAMETERS_$(1)),$(name) \
  $(word $(PARAMETER_INDEX_$(name)),$(BUILD_$(2)))) $(call TOP_EXTRA_$(1),$(2))

# Free memory for the progress lines of the long runs
available_memory = $$(free -g | awk '/^Mem/ {print $$7}') GiB available

check_top = $(if $(filter $(1),$(3)),,$(error syn: FAIL, $(1) is not one of $(3))) \
  $(if $(BUILD_$(2)),,$(error syn: FAIL, build $(2) is not one of $(BUILDS)))

# ORFS places results under <dir>/results/asap7/<top>/<build>
orfs = $(MAKE) -C $(1) -f $(ORFS_MAKEFILE) DESIGN_CONFIG=$(SYN_CONFIG) \
  CZ_ROOT=$(SYN_ROOT) CZ_TOP=$(2) CZ_PARAMS="$(call top_params,$(2),$(3))" FLOW_VARIANT=$(3)

.PHONY: synth synth-unit pnr pnr-unit pnr-release pnr-check pnr-coverage flow-home

flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(ORFS_MAKEFILE)" || \
	  { echo "syn: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }

# Synthesize and time the whole design, or one top with SYNTH_TOP
ifeq ($(strip $(SYNTH_TOP)),)
synth: synth-top
else
synth: synth-unit
endif

# Synthesize one top flat and time it at the slow corner
synth-unit: flow-home
	$(call check_top,$(SYNTH_TOP),$(SYNTH_BUILD),$(SYNTH_TOPS))
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP), build $(SYNTH_BUILD), $(call top_params,$(SYNTH_TOP),$(SYNTH_BUILD))"
	TMPDIR=/tmp TERM=$${TERM:-dumb} /usr/bin/time -f "synth: $(SYNTH_TOP) $(SYNTH_BUILD), wall %e s, peak %M KiB" \
	  $(call orfs,$(SYNTH_DIR),$(SYNTH_TOP),$(SYNTH_BUILD)) synth
	@echo "synth: timing the netlist"
	set -o pipefail; cd $(SYNTH_DIR) && CZ_TOP=$(SYNTH_TOP) \
	  CZ_NETLIST=results/asap7/$(SYNTH_TOP)/$(SYNTH_BUILD)/1_2_yosys.v \
	  CZ_SDC=$(SYN_ROOT)/syn/cz_acl.sdc CZ_LIBS="$$($(call orfs,$(SYNTH_DIR),$(SYNTH_TOP),$(SYNTH_BUILD)) \
	  --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  sta -no_init -exit $(SYN_ROOT)/syn/synth_sta.tcl | tee $(SYNTH_TOP)_$(SYNTH_BUILD)_sta.log
	@echo "synth: cells, flops, macros and area"
	@grep -E "[0-9] +[0-9.E+]+ +cells$$|DFF|fakeram|fakeregfile|Chip area" \
	  $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/$(SYNTH_BUILD)/synth_stat.txt

# Lay out one top to a routed, checked design. PNR_STAGE stops the flow after
# an ORFS stage (synth, floorplan, place, cts, grt, route); a later make pnr
# of the same top goes on from there. A whole run ends in make pnr-check
# unless PNR_CHECK is empty.
PNR_STAGE ?=
PNR_CHECK ?= yes
pnr-unit: flow-home
	$(call check_top,$(PNR_TOP),$(PNR_BUILD),$(LAYOUT_TOPS))
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(PNR_TOP), build $(PNR_BUILD), $(call top_params,$(PNR_TOP),$(PNR_BUILD)) $(PNR_STAGE)"
	$(call orfs,$(PNR_DIR),$(PNR_TOP),$(PNR_BUILD)) $(PNR_STAGE)
	@echo "pnr: reports in $(PNR_DIR)/reports/asap7/$(PNR_TOP)/$(PNR_BUILD)"
	$(if $(PNR_STAGE)$(if $(PNR_CHECK),,no),,@$(MAKE) --no-print-directory pnr-check PNR_CHECK_TOPS=$(PNR_TOP))

# Lay out and check every unit, run the gate-level checks and check that
# every cell of the design lies in a layout top, or lay out one top with
# PNR_TOP. A failing step fails the target once the others have run.
ifeq ($(strip $(PNR_TOP)),)
pnr: flow-home
	@failed=""; \
	$(MAKE) --no-print-directory pnr-release PNR_BUILD=min || failed="$$failed layout"; \
	$(MAKE) --no-print-directory gate-reset || failed="$$failed gate-reset"; \
	$(MAKE) --no-print-directory gate-test || failed="$$failed gate-test"; \
	$(MAKE) --no-print-directory pnr-coverage || failed="$$failed coverage"; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL:$$failed"; exit 1; fi; \
	echo "pnr: PASS, $(words $(PNR_UNITS)) layout tops, gate-level checks and coverage"
else
pnr: pnr-unit
endif

# Lay out the release tops side by side from clean stage folders, then check
# them all. A top waits until its PNR_MEMORY figure fits in what the running
# tops leave of PNR_MEMORY_BUDGET, and the largest waiting top starts first.
# A top whose flow stops fails the target once the others have run, and its
# stale reports cannot pass the check. Each run takes NUM_CORES threads (by
# default every core), so the runs share the cores.
PNR_MEMORY_RESERVE ?= 2
PNR_MEMORY_BUDGET ?= $(shell awk '/^MemTotal/ {print int($$2 / 1000000) - $(PNR_MEMORY_RESERVE)}' /proc/meminfo)
PNR_JOBS ?= 4
PNR_UNIT_COMMAND ?= $(MAKE) --no-print-directory pnr-unit PNR_BUILD=min PNR_CHECK=
PNR_CHECK_COMMAND ?= $(MAKE) --no-print-directory pnr-check PNR_BUILD=min

# Keep $(MAKE) out of this line, so that make -n prints the layouts instead
# of starting them
pnr-release: flow-home
	@PNR_UNIT_COMMAND='$(PNR_UNIT_COMMAND)' PNR_CHECK_COMMAND='$(PNR_CHECK_COMMAND)' \
	  bash syn/pnr_release.sh $(PNR_DIR) "$(PNR_MEMORY_BUDGET)" "$(PNR_JOBS)" \
	  $(foreach unit,$(PNR_UNITS),$(unit):$(PNR_MEMORY_$(unit)))

# Routing, DRC and per-corner slack of every layout top, from the ORFS reports
pnr-check:
	python3 syn/pnr_check.py $(PNR_DIR) $(PNR_BUILD) $(PNR_CHECK_TOPS)

# Check that the layout tops hold every cell of the design, from the top's
# own logic synthesized with every unit as a black box (make synth-top)
pnr-coverage: flow-home
	$(MAKE) --no-print-directory synth-top-glue SYNTH_BUILD=$(PNR_BUILD)
	python3 syn/pnr_check.py --glue \
	  $(abspath $(BUILD))/synth-top/$(PNR_BUILD)/orfs/reports/asap7/cz_acl_top/$(PNR_BUILD)/synth_stat.txt $(PNR_UNITS)

# Gate-level checks of the minimum-build top (outside CI)
#
# Both checks run on the synthesized netlist with every standard cell expanded
# into its Liberty function and every flip-flop mapped onto a primitive of
# syn/models. make gate-reset starts it from X in Icarus and checks that every
# control output is known after reset, and make gate-test runs a short random
# mix on it in Verilator. Both take the RAM macros from syn/models.
GATE_DIR ?= $(abspath $(BUILD))/gate
GATE_NETLIST = $(GATE_DIR)/results/asap7/cz_acl_top/min/1_2_yosys.v
GATE_FLAT = $(GATE_DIR)/cz_acl_top_flat.v
GATE_RAM_MODELS = $(filter-out syn/models/cz_gate_%,$(wildcard syn/models/*.sv))
GATE_UDPS = $(wildcard syn/models/udp/*.v)
GATE_COMMANDS ?= 200
GATE_CYCLES ?= 200
GATE_MEMORY ?= 4
orfs_variable = $$($(call orfs,$(GATE_DIR),cz_acl_top,min) --no-print-directory print-$(1) | sed -n 's/^$(1): //p')

.PHONY: gate-synth gate-reset gate-test

gate-synth: $(GATE_NETLIST)

# Synthesize hierarchically so that ABC maps one module at a time. A flat run
# hands ABC the whole top as one module and does not finish in an hour.
# Instances of equal RTL are merged into one module first
# (syn/gate_dedup.tcl), so that each unit is mapped once and the simulators
# read it once.
$(GATE_NETLIST): $(RTL_FILES) syn/config.mk syn/gate_dedup.tcl
	@$(MAKE) --no-print-directory flow-home
	@mkdir -p $(GATE_DIR)
	@echo "gate: hierarchical synthesis of cz_acl_top, build min"
	TMPDIR=/tmp TERM=$${TERM:-dumb} /usr/bin/time -f "gate: synthesis wall %e s, peak %M KiB" \
	  $(call orfs,$(GATE_DIR),cz_acl_top,min) SYNTH_HIERARCHICAL=1 \
	  SYNTH_CANONICALIZE_TCL=$(SYN_ROOT)/syn/gate_dedup.tcl synth
	@grep -E "[0-9] +[0-9.E+]+ +cells$$|Chip area" \
	  $(GATE_DIR)/reports/asap7/cz_acl_top/min/synth_stat.txt

# Expand the cells into their Liberty functions
$(GATE_FLAT): $(GATE_NETLIST) syn/gate_flatten.tcl syn/gate_flops.v
	@echo "gate: expanding the cells of $(GATE_NETLIST)"
	CZ_NETLIST=$(GATE_NETLIST) CZ_FLAT=$@ CZ_FLOP_MAP=syn/gate_flops.v \
	  CZ_CELL_LIBS="$(call orfs_variable,WC_NLDM_LIB_FILES)" \
	  CZ_MACRO_LIBS="$(call orfs_variable,ADDITIONAL_LIBS)" \
	  TMPDIR=/tmp /usr/bin/time -f "gate: expansion wall %e s, peak %M KiB" \
	  yosys -q -l $(GATE_DIR)/flatten.log -c syn/gate_flatten.tcl

# Check the flip-flop primitives against the Yosys cell models, then start
# the netlist from X in Icarus and check the control outputs after reset
gate-reset: $(GATE_FLAT)
	@echo "gate: flip-flop primitives against the Yosys cell models"
	iverilog -g2012 -o $(GATE_DIR)/flops.vvp -s cz_gate_flops_tb $(GATE_UDPS) \
	  $$(yosys-config --datdir)/simcells.v dv/gate/cz_gate_flops_tb.sv
	set -o pipefail; vvp -n $(GATE_DIR)/flops.vvp | tee $(GATE_DIR)/flops.log
	@grep -q "gate flops: PASS" $(GATE_DIR)/flops.log || { echo "gate: FAIL, see $(GATE_DIR)/flops.log"; exit 1; }
	@echo "gate: Icarus build of $(GATE_FLAT)"
	/usr/bin/time -f "gate: Icarus build wall %e s, peak %M KiB" \
	  iverilog -g2012 -o $(GATE_DIR)/reset.vvp -s cz_gate_reset_tb \
	  $(GATE_RAM_MODELS) $(GATE_UDPS) $(GATE_FLAT) dv/gate/cz_gate_reset_tb.sv
	@echo "gate: Icarus run, $(GATE_CYCLES) cycles after reset"
	set -o pipefail; /usr/bin/time -f "gate: Icarus run wall %e s, peak %M KiB" \
	  vvp -n $(GATE_DIR)/reset.vvp +CZ_GATE_CYCLES=$(GATE_CYCLES) | tee $(GATE_DIR)/reset.log
	@grep -q "gate reset: PASS" $(GATE_DIR)/reset.log || { echo "gate: FAIL, see $(GATE_DIR)/reset.log"; exit 1; }

# Run a short random mix on the netlist. Verilator keeps the whole netlist in
# memory at about 14 KiB a cell, so the largest units (GATE_BLOCKS) are each
# verilated alone into a library with --lib-create, and the testbench run
# takes their wrappers instead of their netlists. Each run then reads only
# its own module files, found by -y in one file per module. -fno-dfg cut the
# memory of the overflow array by a third at no cost in time. gcc compiles
# at -O0, because at -O1 it took about eight times as long on the ring fetch
# alone.
# Every process is held under GATE_MEMORY GiB of address space, so that a
# build that outgrows a shared machine fails instead of taking memory from
# the layout runs beside it.
GATE_BLOCKS ?= cz_bucket_bank_group cz_overflow_group cz_bucket_control cz_completion_writer \
  cz_descriptor_reader cz_epoch_ctrl cz_update_front cz_placement cz_update_back cz_hit_counter_bank
GATE_MODULES = $(GATE_DIR)/modules
GATE_LIBRARIES = $(GATE_DIR)/libraries
GATE_LIMIT = prlimit --as=$$(($(GATE_MEMORY) << 30))
GATE_VERILATOR = $(GATE_LIMIT) verilator -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
  -O1 -fno-dfg \
  --x-assign unique --x-initial unique -CFLAGS -O0 --output-split 20000 --output-split-cfuncs 2000 \
  -y $(GATE_MODULES) -y syn/models +libext+.v+.sv
space := $(subst ,, )

# Verilate and compile each block once per netlist
$(GATE_LIBRARIES)/blocks.txt: $(GATE_FLAT)
	@echo "gate: one file per module of $(GATE_FLAT)"
	rm -rf $(GATE_MODULES) $(GATE_LIBRARIES)
	mkdir -p $(GATE_MODULES) $(GATE_LIBRARIES)
	awk '/^module / { name = $$2; sub(/^\\/, "", name); sub(/\(.*/, "", name); \
	  file = "$(GATE_MODULES)/" name ".v" } file { print > file } \
	  /^endmodule/ { close(file); file = "" }' $(GATE_FLAT)
	ls $(GATE_MODULES) | sed -n 's/\.v$$//p' | grep -E '^($(subst $(space),|,$(strip $(GATE_BLOCKS))))_[0-9]+$$' \
	  > $(GATE_LIBRARIES)/blocks.list || { echo "gate: FAIL, no module of $(GATE_BLOCKS) in the netlist"; exit 1; }
	@echo "gate: $$(wc -l < $(GATE_LIBRARIES)/blocks.list) libraries, at most $(GATE_MEMORY) GiB a process"
	@set -e; for block in $$(cat $(GATE_LIBRARIES)/blocks.list); do \
	  echo "gate: verilating $$block"; \
	  /usr/bin/time -o $(GATE_LIBRARIES)/$$block.time -f "gate: $$block verilation wall %e s, peak %M KiB" \
	    $(GATE_VERILATOR) --cc --lib-create $$block --top-module $$block $(GATE_MODULES)/$$block.v \
	    --Mdir $(GATE_LIBRARIES)/$$block > $(GATE_LIBRARIES)/$$block.log 2>&1 || \
	    { tail -5 $(GATE_LIBRARIES)/$$block.log; echo "gate: FAIL, verilation of $$block"; exit 1; }; \
	  cat $(GATE_LIBRARIES)/$$block.time; \
	  /usr/bin/time -o $(GATE_LIBRARIES)/$$block.time -f "gate: $$block C++ build wall %e s, peak %M KiB" \
	    $(GATE_LIMIT) make -C $(GATE_LIBRARIES)/$$block -f V$$block.mk -j $(or $(JOBS),2) lib$$block.a \
	    >> $(GATE_LIBRARIES)/$$block.log 2>&1 || \
	    { tail -5 $(GATE_LIBRARIES)/$$block.log; echo "gate: FAIL, C++ build of $$block"; exit 1; }; \
	  cat $(GATE_LIBRARIES)/$$block.time; \
	done
	mv $(GATE_LIBRARIES)/blocks.list $@

gate-test: $(GATE_LIBRARIES)/blocks.txt
	rm -rf $(GATE_DIR)/verilator
	@echo "gate: verilating the top-level testbench on the netlist"
	/usr/bin/time -o $(GATE_DIR)/verilator.time -f "gate: testbench verilation wall %e s, peak %M KiB" \
	  $(GATE_VERILATOR) --main --exe --timing --assert -j $(or $(JOBS),2) \
	  +define+CZ_GATE --top-module cz_tb_top -f dv/gate/files.f $(GATE_MODULES)/cz_acl_top.v \
	  $$(for block in $$(cat $(GATE_LIBRARIES)/blocks.txt); do \
	    echo $(GATE_LIBRARIES)/$$block/$$block.sv $(GATE_LIBRARIES)/$$block/lib$$block.a; done) \
	  $(call build_params,min) --Mdir $(GATE_DIR)/verilator > $(GATE_DIR)/verilator.log 2>&1 || \
	  { tail -5 $(GATE_DIR)/verilator.log; echo "gate: FAIL, verilation, see $(GATE_DIR)/verilator.log"; exit 1; }
	@cat $(GATE_DIR)/verilator.time
	@grep "Verilator: Walltime" $(GATE_DIR)/verilator.log
	@echo "gate: compiling the generated C++, $(or $(JOBS),2) jobs"
	/usr/bin/time -o $(GATE_DIR)/compile.time -f "gate: C++ build wall %e s, peak %M KiB" \
	  $(GATE_LIMIT) make -C $(GATE_DIR)/verilator -f Vcz_tb_top.mk -j $(or $(JOBS),2) \
	  > $(GATE_DIR)/compile.log 2>&1 || \
	  { tail -5 $(GATE_DIR)/compile.log; echo "gate: FAIL, C++ build, see $(GATE_DIR)/compile.log"; exit 1; }
	@cat $(GATE_DIR)/compile.time
	@echo "gate: random mix, $(GATE_COMMANDS) commands"
	set -o pipefail; /usr/bin/time -f "gate: random mix wall %e s, peak %M KiB" \
	  $(GATE_DIR)/verilator/Vcz_tb_top +CZ_TEST=random_mix +CZ_SEED=2202 \
	  +CZ_COMMANDS=$(GATE_COMMANDS) +verilator+seed+1 +verilator+rand+reset+2 | tee $(GATE_DIR)/random_mix.log
	@grep -q "^PASS" $(GATE_DIR)/random_mix.log || { echo "gate: FAIL, see $(GATE_DIR)/random_mix.log"; exit 1; }

# Hierarchical synthesis and timing of the whole design (outside CI)
#
# make synth-top synthesizes each distinct unit of PNR_UNITS once at
# SYNTH_BUILD, then the top's own logic with those units as black boxes,
# links the netlists into one hierarchical netlist and times it with one
# OpenSTA run. Instances of one unit share its netlist, so every instance
# constant (a memory identifier, a first entry) is a strapped input port. A
# unit netlist is made again only when a file of its own hierarchy, its
# parameters or the config change, from the dependency lists that slang
# writes beside it.
TOP_SYNTH_DIR = $(abspath $(BUILD))/synth-top/$(SYNTH_BUILD)
TOP_UNITS = $(PNR_UNITS)
TOP_UNIT_NETLISTS = $(TOP_UNITS:%=$(TOP_SYNTH_DIR)/units/%.v)
TOP_GLUE = $(TOP_SYNTH_DIR)/units/cz_acl_top_glue.v
TOP_LINKED = $(TOP_SYNTH_DIR)/cz_acl_top.v
TOP_ORFS_RESULTS = $(TOP_SYNTH_DIR)/orfs/results/asap7
TOP_ORFS_REPORTS = $(TOP_SYNTH_DIR)/orfs/reports/asap7

# -G name=value for slang from name and value pairs
slang_params = $(if $(strip $(1)),-G $(word 1,$(1))=$(word 2,$(1)) $(call slang_params,$(wordlist 3,$(words $(1)),$(1))))

# Run the ORFS Yosys steps alone, with the wall time and peak memory
top_yosys = TMPDIR=/tmp TERM=$${TERM:-dumb} /usr/bin/time -o $(TOP_SYNTH_DIR)/logs/$(1).time \
  -f "synth-top: $(1) wall %e s, peak %M KiB" \
  $(call orfs,$(TOP_SYNTH_DIR)/orfs,$(1),$(SYNTH_BUILD)) $(2) clean_synth do-yosys-canonicalize do-yosys \
  > $(TOP_SYNTH_DIR)/logs/$(1).log 2>&1 || { tail -20 $(TOP_SYNTH_DIR)/logs/$(1).log; \
  echo "synth-top: FAIL, Yosys on $(1), see $(TOP_SYNTH_DIR)/logs/$(1).log"; exit 1; }; \
  cat $(TOP_SYNTH_DIR)/logs/$(1).time

.PHONY: synth-top synth-top-netlist synth-top-glue

ifneq ($(filter synth-top synth-top-netlist $(if $(strip $(SYNTH_TOP)),,synth),$(MAKECMDGOALS)),)
-include $(TOP_UNITS:%=$(TOP_SYNTH_DIR)/units/%.d)
endif

$(TOP_SYNTH_DIR)/units/%.d: $(RTL_FILES) rtl/cz_acl.f
	$(call check_top,$*,$(SYNTH_BUILD),$(TOP_UNITS))
	@mkdir -p $(@D)
	@slang -q --ignore-unknown-modules --max-constexpr-steps 100000000 -D SYNTHESIS --top $* \
	  $(call slang_params,$(call top_params,$*,$(SYNTH_BUILD))) --depfile-trim \
	  --depfile-target $(@:.d=.v) --Mmodule $@ $(RTL_FILES) > $(@:.d=.slang.log) 2>&1 || \
	  { cat $(@:.d=.slang.log); echo "synth-top: FAIL, no file list for $*"; exit 1; }

$(TOP_SYNTH_DIR)/units/%.v: syn/config.mk
	@$(MAKE) --no-print-directory flow-home
	@mkdir -p $(@D) $(TOP_SYNTH_DIR)/logs $(TOP_SYNTH_DIR)/orfs
	@echo "synth-top: unit $*, build $(SYNTH_BUILD), $(call top_params,$*,$(SYNTH_BUILD)), $(available_memory)"
	@$(call top_yosys,$*)
	cp $(TOP_ORFS_RESULTS)/$*/$(SYNTH_BUILD)/1_2_yosys.v $@
	@grep -E "[0-9] +[0-9.E+]+ +cells$$" $(TOP_ORFS_REPORTS)/$*/$(SYNTH_BUILD)/synth_stat.txt | \
	  tail -1 | sed "s/^/synth-top: $* /"

# Synthesize the top's own logic with every unit as a black box. Yosys
# writes each black box instance with its parameters, which OpenSTA does not
# read, so they are dropped.
$(TOP_GLUE): $(RTL_FILES) syn/config.mk
	@$(MAKE) --no-print-directory flow-home
	@mkdir -p $(@D) $(TOP_SYNTH_DIR)/logs $(TOP_SYNTH_DIR)/orfs
	@echo "synth-top: the top's own logic, build $(SYNTH_BUILD), units as black boxes"
	@$(call top_yosys,cz_acl_top,SYNTH_BLACKBOXES="$(TOP_UNITS)")
	awk '/^  cz_[a-z0-9_]+ #\($$/ { name = $$1; skip = 1; next } \
	  skip && /^  \) / { sub(/^  \) /, "  " name " "); skip = 0 } !skip' \
	  $(TOP_ORFS_RESULTS)/cz_acl_top/$(SYNTH_BUILD)/1_2_yosys.v > $@
	@grep -E "[0-9] +[0-9.E+]+ +cells$$" $(TOP_ORFS_REPORTS)/cz_acl_top/$(SYNTH_BUILD)/synth_stat.txt | \
	  tail -1 | sed "s/^/synth-top: top logic /"

$(TOP_LINKED): $(TOP_GLUE) $(TOP_UNIT_NETLISTS)
	cat $^ > $@

synth-top-netlist: flow-home $(TOP_LINKED)

synth-top-glue: flow-home $(TOP_GLUE)

# Time the linked netlist at the slow corner
synth-top: synth-top-netlist
	@echo "synth-top: timing the linked netlist, $(available_memory)"
	set -o pipefail; cd $(TOP_SYNTH_DIR) && CZ_NETLIST=$(TOP_LINKED) CZ_UNITS="$(TOP_UNITS)" \
	  CZ_SDC=$(SYN_ROOT)/syn/cz_acl.sdc CZ_LIBS="$$($(call orfs,$(TOP_SYNTH_DIR)/orfs,cz_acl_top,$(SYNTH_BUILD)) \
	  --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  /usr/bin/time -f "synth-top: OpenSTA wall %e s, peak %M KiB" \
	  sta -no_init -exit $(SYN_ROOT)/syn/top_sta.tcl 2>&1 | tee cz_acl_top_sta.log

# Synthesis and place and route through OpenROAD-flow-scripts (outside CI)
#
# The whole design is past 40,000 cells even at the minimum build, because the
# rule directory, the action tables, the counter banks and the free list are
# sized by the rule count and not by TREES, LEAVES, SLOTS or OVERFLOW. The
# release flow therefore lays out the units one at a time at the minimum
# build (TREES 2, LEAVES 64, SLOTS 8, OVERFLOW 32), from this config and SDC
# (make pnr-release), and make pnr-check reads their reports. make synth
# synthesizes and times the whole design at the default build. Pick another
# top or build with, for example:
#
#   make pnr PNR_TOP=cz_overflow_group
#   make synth SYNTH_TOP=cz_overflow_array SYNTH_BUILD=max

ORFS_MAKEFILE = $(FLOW_HOME)/Makefile
SYN_CONFIG = $(abspath syn/config.mk)
SYN_ROOT = $(abspath .)

SYNTH_TOP ?= cz_acl_top
SYNTH_BUILD ?= default
PNR_TOP ?= cz_acl_top
PNR_BUILD ?= min
SYNTH_DIR ?= $(abspath $(BUILD))/synth
PNR_DIR ?= $(abspath $(BUILD))/pnr

# Layout tops of the release, smallest first. cz_priority_tree is the
# overflow array's reduction across its entry groups, one lane of it.
PNR_UNITS = cz_key_intake cz_tree_index cz_priority_tree cz_overflow_group cz_ring_fetch cz_regs \
  cz_result_resolver cz_epoch_ctrl cz_update_engine cz_hit_counters
PNR_CHECK_TOPS ?= $(PNR_UNITS)

# Build parameters each top takes, by position in BUILD_<name>
PARAMETER_INDEX_TREES = 1
PARAMETER_INDEX_LEAVES = 2
PARAMETER_INDEX_SLOTS = 3
PARAMETER_INDEX_OVERFLOW = 4
TOP_PARAMETERS_cz_acl_top = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_bucket_match = LEAVES SLOTS
TOP_PARAMETERS_cz_overflow_array = OVERFLOW
TOP_PARAMETERS_cz_result_resolver = TREES
TOP_PARAMETERS_cz_tree_index = TREES LEAVES
TOP_PARAMETERS_cz_update_engine = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_epoch_ctrl = TREES LEAVES SLOTS OVERFLOW
TOP_PARAMETERS_cz_regs = TREES LEAVES SLOTS OVERFLOW
LAYOUT_TOPS = cz_acl_top cz_bucket_match cz_overflow_array $(PNR_UNITS)

# The overflow reduction takes one input per group of eight entries and
# reaches the resolve stage six cycles after the group trees
build_overflow = $(word $(PARAMETER_INDEX_OVERFLOW),$(BUILD_$(1)))
TOP_EXTRA_cz_priority_tree = INPUTS $(shell echo $$(($(call build_overflow,$(1)) / 8))) LATENCY 6

# Name and value pairs for top $(1) at build $(2)
top_params = $(foreach name,$(TOP_PARAMETERS_$(1)),$(name) \
  $(word $(PARAMETER_INDEX_$(name)),$(BUILD_$(2)))) $(call TOP_EXTRA_$(1),$(2))

check_top = $(if $(filter $(1),$(LAYOUT_TOPS)),,$(error syn: FAIL, $(1) is not one of $(LAYOUT_TOPS))) \
  $(if $(BUILD_$(2)),,$(error syn: FAIL, build $(2) is not one of $(BUILDS)))

# ORFS places results under <dir>/results/asap7/<top>/<build>
orfs = $(MAKE) -C $(1) -f $(ORFS_MAKEFILE) DESIGN_CONFIG=$(SYN_CONFIG) \
  CZ_ROOT=$(SYN_ROOT) CZ_TOP=$(2) CZ_PARAMS="$(call top_params,$(2),$(3))" FLOW_VARIANT=$(3)

.PHONY: synth pnr pnr-release pnr-check flow-home

flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(ORFS_MAKEFILE)" || \
	  { echo "syn: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }

# Synthesize one top and time it at the slow corner
synth: flow-home
	$(call check_top,$(SYNTH_TOP),$(SYNTH_BUILD))
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP), build $(SYNTH_BUILD), $(call top_params,$(SYNTH_TOP),$(SYNTH_BUILD))"
	$(call orfs,$(SYNTH_DIR),$(SYNTH_TOP),$(SYNTH_BUILD)) synth
	@echo "synth: timing the netlist"
	set -o pipefail; cd $(SYNTH_DIR) && CZ_TOP=$(SYNTH_TOP) \
	  CZ_NETLIST=results/asap7/$(SYNTH_TOP)/$(SYNTH_BUILD)/1_2_yosys.v \
	  CZ_SDC=$(SYN_ROOT)/syn/cz_acl.sdc CZ_LIBS="$$($(call orfs,$(SYNTH_DIR),$(SYNTH_TOP),$(SYNTH_BUILD)) \
	  --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  sta -no_init -exit $(SYN_ROOT)/syn/synth_sta.tcl | tee $(SYNTH_TOP)_$(SYNTH_BUILD)_sta.log
	@grep -A12 "Chip area\|Number of cells" \
	  $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/$(SYNTH_BUILD)/synth_stat.txt | head -20

# Lay out one top to a routed, checked design
pnr: flow-home
	$(call check_top,$(PNR_TOP),$(PNR_BUILD))
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(PNR_TOP), build $(PNR_BUILD), $(call top_params,$(PNR_TOP),$(PNR_BUILD))"
	$(call orfs,$(PNR_DIR),$(PNR_TOP),$(PNR_BUILD))
	@echo "pnr: reports in $(PNR_DIR)/reports/asap7/$(PNR_TOP)/$(PNR_BUILD)"

# Lay out every release top in turn, then check them all. A top whose flow
# stops is reported by the check, so the others still run.
pnr-release: flow-home
	@for unit in $(PNR_UNITS); do \
	  echo "pnr-release: $$unit"; \
	  $(MAKE) --no-print-directory pnr PNR_TOP=$$unit PNR_BUILD=min || \
	    echo "pnr-release: FAIL, the flow stopped on $$unit"; \
	done
	$(MAKE) --no-print-directory pnr-check PNR_BUILD=min

# Routing, DRC and per-corner slack of every layout top, from the ORFS reports
pnr-check:
	python3 syn/pnr_check.py $(PNR_DIR) $(PNR_BUILD) $(PNR_CHECK_TOPS)

# Synthesis and place and route through OpenROAD-flow-scripts (outside CI)

ORFS_MAKEFILE = $(FLOW_HOME)/Makefile
SYN_CONFIG = $(abspath syn/config.mk)
SYN_ROOT = $(abspath .)

# Full build for synthesis, reduced build for place and route
SYNTH_PARAMS = TREES 4 LEAVES 512 SLOTS 16 OVERFLOW 128
PNR_PARAMS = TREES 2 LEAVES 64 SLOTS 8 OVERFLOW 32
SYNTH_DIR ?= $(abspath $(BUILD))/synth
PNR_DIR ?= $(abspath $(BUILD))/pnr

orfs = $(MAKE) -C $(1) -f $(ORFS_MAKEFILE) DESIGN_CONFIG=$(SYN_CONFIG) \
  CZ_ROOT=$(SYN_ROOT) CZ_PARAMS="$(2)" FLOW_VARIANT=$(3)

.PHONY: synth pnr flow-home

flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(ORFS_MAKEFILE)" || \
	  { echo "syn: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }

# Synthesize the full build and time it at the slow corner
synth: flow-home
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: full build, $(SYNTH_PARAMS)"
	$(call orfs,$(SYNTH_DIR),$(SYNTH_PARAMS),full) synth
	@echo "synth: timing the netlist"
	cd $(SYNTH_DIR) && CZ_NETLIST=results/asap7/cz_acl/full/1_synth.v \
	  CZ_SDC=$(SYN_ROOT)/syn/cz_acl.sdc CZ_LIBS="$$($(call orfs,$(SYNTH_DIR),$(SYNTH_PARAMS),full) \
	  --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  sta -no_init -exit $(SYN_ROOT)/syn/synth_sta.tcl | tee synth_sta.log
	@grep -A12 "Chip area\|Number of cells" $(SYNTH_DIR)/reports/asap7/cz_acl/full/synth_stat.txt | head -20

# Place and route the reduced build to a routed, checked layout
pnr: flow-home
	@mkdir -p $(PNR_DIR)
	@echo "pnr: reduced build, $(PNR_PARAMS)"
	$(call orfs,$(PNR_DIR),$(PNR_PARAMS),reduced)
	@echo "pnr: reports in $(PNR_DIR)/reports/asap7/cz_acl/reduced"

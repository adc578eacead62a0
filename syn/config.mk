# OpenROAD flow configuration for Chenzhou-ACL on ASAP7
#
# CZ_ROOT is the repository root, CZ_TOP the layout top and CZ_PARAMS its
# build parameters; syn/syn.mk sets all three.

export PLATFORM = asap7
export DESIGN_NAME = $(CZ_TOP)
export DESIGN_NICKNAME = $(CZ_TOP)

export VERILOG_FILES = $(addprefix $(CZ_ROOT)/,$(shell cat $(CZ_ROOT)/rtl/cz_acl.f))
export VERILOG_TOP_PARAMS = $(CZ_PARAMS)
export SDC_FILE = $(CZ_ROOT)/syn/cz_acl.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_SLANG_ARGS = --max-constexpr-steps 100000000
export ADDER_MAP_FILE :=

# Slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros the RAM wrappers map onto
CZ_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(CZ_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CZ_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Keep the clock tree options at the ORFS defaults. A macro cluster size of
# one, which would give every macro clock pin a buffer of its own, stops
# OpenROAD 26Q2 clock tree synthesis with a segmentation fault, and a size of
# two or a diameter limit gave a larger macro to flop skew than the default.
# The skew is set by the macro placement below instead.

# Let hold repair use the platform's hold buffers (HB1xp67 to HB4xp67). The
# platform marks every weak cell dont-use by the patterns *x1p* and *xp*, which
# take the HB cells too, so repair fell back on BUFx2 (about 13 ps at the fast
# corner against 34 ps for HB4xp67) and hit the resizer's buffer limit on the
# bucket bank group's macro inputs. Override lists the weak cells by name
# instead, without the HB cells.
CZ_WEAK_CELLS := $(shell zcat -f $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_*_nldm_*.lib* | \
  sed -n 's/^ *cell *( *\([A-Za-z0-9_]*\(x1p\|xp\)[A-Za-z0-9_]*\) *).*/\1/p' | sort -u)
ifeq ($(strip $(CZ_WEAK_CELLS)),)
$(error syn: FAIL, no weak cells found in the ASAP7 Liberty files for the dont-use list)
endif
override export DONT_USE_CELLS = $(filter-out HB%,$(CZ_WEAK_CELLS)) SDF* ICG*

# Leave room beside the logic for hold buffers (40% core utilization where no
# die is given below), and repair hold a little past zero so that routed
# parasitics do not reopen it
export PLACE_DENSITY ?= 0.50
export HOLD_SLACK_MARGIN ?= 20

# Place the RAMs of the result resolver (27 macros), the epoch controller
# (12), the update engine's front end (32) and a hit counter group (16) by
# hand (syn/macro_array.tcl), in a die sized to them. At 40% utilization the
# macro placer spread the resolver's action RAMs around a 484 um die away
# from the flops, and their clock pins came out about 470 ps later than the
# flops, which hold repair could not recover. The front end's directory RAMs
# are 94% of its area, so at 40% utilization its die was 537 um wide, the
# router took 22.2 GB, and 724 macro inputs missed hold after the clock tree.
# A counter group's register files stand in one band of four pairs a tier
# (135 x 85 um), with about 11 um around it for the port registers and hold
# buffers. The counter bank holds no RAM and takes the 40% default.
ifeq ($(CZ_TOP),cz_result_resolver)
export DIE_AREA = 0 0 425 370
export CORE_AREA = 1.08 1.08 423.92 368.92
export MACRO_PLACEMENT_TCL = $(CZ_ROOT)/syn/macro_array.tcl
else ifeq ($(CZ_TOP),cz_epoch_ctrl)
export DIE_AREA = 0 0 192 370
export CORE_AREA = 1.08 1.08 190.92 368.92
export MACRO_PLACEMENT_TCL = $(CZ_ROOT)/syn/macro_array.tcl
else ifeq ($(CZ_TOP),cz_update_front)
export DIE_AREA = 0 0 485 370
export CORE_AREA = 1.08 1.08 483.92 368.92
export MACRO_PLACEMENT_TCL = $(CZ_ROOT)/syn/macro_array.tcl
else ifeq ($(CZ_TOP),cz_hit_counter_group)
export DIE_AREA = 0 0 160 110
export CORE_AREA = 1.08 1.08 158.92 108.92
export MACRO_PLACEMENT_TCL = $(CZ_ROOT)/syn/macro_array.tcl
else ifeq ($(CZ_TOP),cz_update_back)
# Place the back end's pins on two layers each way. Since it took the table
# write encode and select it has 7,376 ports at the minimum build, more than
# its edge holds on M4 and M5 at the placer's two-track spacing even at 30%
# utilization, and at 30% its detailed router had already needed 19.3 GB.
# At 40% the two-layer edge holds about 9,700.
export CORE_UTILIZATION = 40
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
else ifeq ($(CZ_TOP),cz_bucket_shared)
# Size the bucket match's shared unit by its pins. It has 6,773 ports at the
# minimum build and about 1,060 um2 of cells, so at 40% utilization its edge
# would hold about 2,100 pin positions. With its pins on two layers each way
# (below), the 112 um die holds about 8,000. With pins on M4 and M5 alone it
# needed a 196 um die, whose detailed router passed 16.7 GB.
export DIE_AREA = 0 0 112 112
export CORE_AREA = 1.08 1.08 110.92 110.92
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
else ifeq ($(CZ_TOP),cz_acl_control)
# The reset synchronizer and status gates are about ten cells, too few for
# the power grid of a die sized by utilization
export DIE_AREA = 0 0 25 25
export CORE_AREA = 1.08 1.08 23.92 23.92
else
export CORE_UTILIZATION ?= 40
endif

# Pad the cells of the macro tops and derate M2 and M3 for the global router
# (CZ_LAYER_ADJUSTMENT, applied by syn/macro_array.tcl). Their logic gathers
# in one part of a die sized to the RAMs, where the router put its wire on M2
# and M3 and left M4 to M7 nearly empty. Padding also cut the router's pin
# access on the epoch controller from 8.6 to 0.4 CPU minutes.
ifneq ($(MACRO_PLACEMENT_TCL),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export CZ_LAYER_ADJUSTMENT = M2 0.5 M3 0.4
endif

# Repair hold on the macro tops to 70 ps instead of 20. The result
# resolver's action RAM address pins lost 42 ps of BC hold slack between
# global and detailed routing and ended at -22.1 ps, because the hold
# repair sees only the global route parasitics.
ifneq ($(MACRO_PLACEMENT_TCL),)
export HOLD_SLACK_MARGIN = 70
endif

# Place the front end's move and rule ports on one edge (syn/front_pins.tcl),
# because a move passes between them through a single gate
ifeq ($(CZ_TOP),cz_update_front)
export PRE_IO_PLACEMENT_TCL = $(CZ_ROOT)/syn/front_pins.tcl
endif

# Place the shared bucket unit's feedthrough ports on one edge
# (syn/shared_pins.tcl)
ifeq ($(CZ_TOP),cz_bucket_shared)
export PRE_IO_PLACEMENT_TCL = $(CZ_ROOT)/syn/shared_pins.tcl
endif

# Buffer the ports of the hit counter bank with BUFx2. buffer_ports picks
# the smallest buffer the dont-use list allows, a hold buffer (HB2xp67 or
# HB3xp67), and on the bank's inject to write code feedthrough the two port
# buffers took 112 ps of its 550 ps port budget.
ifeq ($(CZ_TOP),cz_hit_counter_bank)
export BUFFER_PORTS_ARGS = -buffer_cell BUFx2_ASAP7_75t_R
endif

# Lay out the descriptor reader without CTS dummy loads. On the RTL with the
# injection mask off the write enable, clock tree synthesis added 400 dummy
# loads to the 8,124 sinks of the register clock, and detailed placement
# failed on one of them (DPL-0036): CTS had put it in the 4 um channel
# between two buffer RAMs, which their 2 um halos fill. The other options
# are the ORFS defaults.
ifeq ($(CZ_TOP),cz_descriptor_reader)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
endif

# Per-corner sign-off report for make pnr-check
export POST_FINAL_REPORT_TCL = $(CZ_ROOT)/syn/pnr_signoff.tcl

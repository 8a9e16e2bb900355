# Layout of one build or unit of Galago-HA on ASAP7, from its synthesis netlist

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_NAME)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/gha_layout.sdc

# RAM macros
# Only the macros that the netlist instantiates are read. Their GDS views are
# empty in the PDK, so the merge must accept empty cells of those names.
LAYOUT_MACROS := $(sort $(shell grep -ohE '^ *fake(ram7?|regfile)_[0-9]+x[0-9]+ ' $(LAYOUT_NETLIST)))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
# Setup is closed at the slow corner and hold at the fast one. The macros
# have one timing view, which both corners share.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
# The large build is mostly RAM, so it is packed tighter than the small one
# for about the same share of free rows around its cells.
LAYOUT_UTILIZATION_large = 60
LAYOUT_UTILIZATION_small = 50
export CORE_UTILIZATION ?= $(or $(LAYOUT_UTILIZATION_$(LAYOUT_NAME)),50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# With 2 um around its RAMs the large build kept about 1,100 spacing and short
# violations at the pin edges of the register files after detailed route, so
# it gets 5 um.
LAYOUT_HALO_large = 5 5
export MACRO_PLACE_HALO = $(or $(LAYOUT_HALO_$(LAYOUT_NAME)),2 2)

# Every macro is nudged along x after macro placement so that its pin column
# sits between M5 tracks, and V4 is blocked just inside the pin edge.
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_align.tcl

# The reset is left untimed until placement has buffered it, and gets its
# budget at the start of clock tree synthesis.
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_budget.tcl

# Once the tree is built, the port delays count from a register at its mean
# insertion delay. The hook sets that up and then runs the step's repair, which
# is skipped here so that it does not pad the inputs for hold against an ideal
# edge first.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/port_reference.tcl

# checks and figures
export POST_DETAIL_ROUTE_TCL = $(LAYOUT_DIR)/route_check.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_report.tcl

export NUM_CORES ?= 4

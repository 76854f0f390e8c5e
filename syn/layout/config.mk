# ============================================================================
# config.mk : layout settings of the large and small builds
# ============================================================================
# BUILD selects the parameter list rtl/build_$(BUILD).f. The paths below are
# taken from this file's place, so the flow can run from any folder.
BUILD          ?= small
LAYOUT_DIR     := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR       := $(abspath $(LAYOUT_DIR)/../..)

export DESIGN_NAME     = bhn_top
export DESIGN_NICKNAME = bhn_$(BUILD)
export PLATFORM        = asap7

# ----------------------------------------------------------------------------
# Sources and constraints
# ----------------------------------------------------------------------------
# The sources and top parameters are read from the build's file lists. A
# netlist given in SYNTH_NETLIST_FILES takes their place.
RTL_LIST_WORDS          := $(shell sed -e 's|//.*||' $(REPO_DIR)/rtl/bhn.f)
export VERILOG_FILES     = $(addprefix $(REPO_DIR)/,$(filter %.v,$(RTL_LIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export VERILOG_TOP_PARAMS = $(shell sed -n -e 's/^-G\([A-Za-z_0-9]*\)=\([^ ]*\).*/\1 \2/p' \
                              $(REPO_DIR)/rtl/build_$(BUILD).f)
export SDC_FILE          = $(REPO_DIR)/syn/bhn.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Directory arrays and their check bits, PLRU state, line buffer,
# write-back buffer, request queue and atomic operands. The small build has
# no fakeregfile_32x46.
MACRO_NAMES            := fakeram7_256x256 \
                          fakeram7_256x32 \
                          fakeregfile_128x64 \
                          fakeregfile_64x64 \
                          fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup and hold are signed off at WC (SS, 0.63 V, 100 C) and at BC (FF,
# 0.77 V, 25 C). The macros have one Liberty view, used at both corners.
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# Both builds place their macros by script (macro_place_common.tcl and the
# build's own file): directory arrays in rows along the bottom and top core
# edges, each with a 14 um channel at its pin edge and its check bit array
# stacked on the core side, and the register files in columns along the
# core edges, pins facing the core. The macro placer finds no macro left to
# place, so its halo has no effect.
#
# Rows are cut for 22 um beside every macro. That keeps the channels free
# of cells, which with cells in them left shorts on M6 beside the bottom
# row, and makes the halos of neighbouring check arrays meet, so the strip
# of check arrays holds no cells either.
export MACRO_ROWS_HALO_X = 22

ifeq ($(BUILD),large)
# The large build's row of 16 arrays fills the core width. The automatic
# placement before it put register files 5 um apart with their pin edges
# facing, and the router left 1563 violations there, most on M4. With 12 um
# channels in a core 725.22 um wide, global routing could not clear the
# channels of the bottom row after timing repair.
#
# The core is 758.16 by 555.12 um. The check arrays take 44.4 um at each
# row. The height grows by twice that over the 479.52 um of the layout
# without them, less 13.2 um taken from the gaps of the register file
# columns, which fill the band between the strips with 3.1 um (east) and
# 3.6 um (west) between macros. The height is a multiple of eight rows,
# which puts the top row on the M4 track grid.
export DIE_AREA          = 0 0 762.48 559.44
export CORE_AREA         = 2.16 2.16 760.32 557.28
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_place_large.tcl
export MACRO_PLACE_HALO  = 6 6

# The rows and columns take the top, bottom and corner lengths of the core
# edges, so the ports are placed on the west and east edges only.
export PLACE_PINS_ARGS   = -exclude top:* -exclude bottom:*
else
# The small build is sized by utilization. Its rows of four arrays start
# at the west core edge and end with their halos about 213 um from the die
# edge, so the ports keep off that stretch of the top and bottom edges. At
# 40 % the router left 289 spacing and short faults on M4, and at 36 % 245
# faults on M4 and M5 beside the east ports; 35 % clears them.
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_place_small.tcl
export MACRO_PLACE_HALO  = 2 2
export PLACE_PINS_ARGS   = -exclude top:0-220 -exclude bottom:0-220
endif
export PLACE_DENSITY    = 0.60

# ----------------------------------------------------------------------------
# Timing repair and reports
# ----------------------------------------------------------------------------
export TNS_END_PERCENT  = 100

# Hold is repaired on estimated wires, at register-to-register paths and at
# the outputs, which the minimum output delay holds to the port budget. The
# routed, extracted BC corner came out 10 ps worse on register-to-register
# paths, so repair keeps 20 ps in hand.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL      = $(LAYOUT_DIR)/time_reset.tcl

# The outputs' hold is repaired once more with a wider margin
# (hold_outputs.tcl). The large build does it after global routing, whose
# estimate is the closer one, and the small build after the clock tree. The
# small build was laid out with the repair after global routing only at 36 %
# utilization, which left router faults beside the east ports with the
# repair at either step.
ifeq ($(BUILD),large)
export HOLD_OUTPUTS_ROUTED  = 1
export POST_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/hold_outputs.tcl
else
export HOLD_OUTPUTS_ROUTED  = 0
export POST_CTS_TCL         = $(LAYOUT_DIR)/hold_outputs.tcl
endif
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl

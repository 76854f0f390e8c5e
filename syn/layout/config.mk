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
# Directory arrays, PLRU state, line buffer, write-back buffer, request
# queue and atomic operands. The small build has no fakeregfile_32x46.
MACRO_NAMES            := fakeram7_256x256 \
                          fakeregfile_128x64 \
                          fakeregfile_64x64 \
                          fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup is signed off at WC (SS, 0.63 V, 100 C) and hold at BC (FF, 0.77 V,
# 25 C). The macros have one Liberty view, used at both corners.
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
CORE_UTILIZATION_large := 50
CORE_UTILIZATION_small := 40
export CORE_UTILIZATION = $(CORE_UTILIZATION_$(BUILD))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60

# The large build's register files were placed 5 um apart with their pin
# edges facing, and the router could not close there (1563 violations, most
# on M4). Its halo is widened to leave channels for those pins.
MACRO_PLACE_HALO_large := 6 6
MACRO_PLACE_HALO_small := 2 2
export MACRO_PLACE_HALO = $(MACRO_PLACE_HALO_$(BUILD))

# ----------------------------------------------------------------------------
# Timing repair and reports
# ----------------------------------------------------------------------------
export TNS_END_PERCENT  = 100

# Hold is repaired on estimated wires. The routed, extracted BC corner
# came out 10 ps worse on register-to-register paths, so repair keeps
# 20 ps in hand.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL      = $(LAYOUT_DIR)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl

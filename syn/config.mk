# ============================================================================
# config.mk : layout of the reduced build on ASAP7
# ============================================================================

# The netlist comes from synthesis (SYNTH_NETLIST_FILES, set by make pnr),
# which also names the design: the reduced build or the hub alone.

export SYN_DIR            := $(abspath $(dir $(DESIGN_CONFIG)))

export PLATFORM            = asap7
export DESIGN_NAME        ?= sno_top_small
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export SDC_FILE            = $(SYN_DIR)/sno_top.sdc

# ============================================================================
# Macros
# ============================================================================

# The RAM wrapper maps arrays over 4,096 bits to the 1R1W register file. Its
# Liberty file has one corner, which serves for both.
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# ============================================================================
# Corners
# ============================================================================

# Setup is signed off at WC and hold at both.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

# About 11,100 port bits set the die edge more than the cell area does. At
# every second track of the edge they would need nearly twice the perimeter,
# so the pins are placed on every track.
export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.55
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# ============================================================================
# Timing repair and reports
# ============================================================================

export SETUP_SLACK_MARGIN  = 0
export HOLD_SLACK_MARGIN   = 10
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

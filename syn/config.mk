# ============================================================================
# config.mk: layout of agr_top in the stock flow on ASAP7
# ============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export DESIGN_NAME     = agr_top
export DESIGN_NICKNAME = agr_top
export PLATFORM        = asap7

# The netlist comes from synthesis of the NUM_PORTS=1 build, which the
# Makefile passes in SYNTH_NETLIST_FILES. The sources are named for the
# flow's bookkeeping only.
export VERILOG_FILES = $(sort $(wildcard $(RTL_DIR)/*.sv))
export SDC_FILE      = $(SYN_DIR)/agr_top.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export TNS_END_PERCENT    = 100

# Hold is repaired to 15 ps beyond each check, because the enable latch and
# the AND gate of a clock gate can sit on different leaves of the clock tree,
# and their skew at the fast corner ate the whole of a zero margin.
export HOLD_SLACK_MARGIN  = 15

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/report_corners.tcl

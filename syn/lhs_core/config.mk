# =============================================================================
# config.mk
# Layout settings for the central controller
# =============================================================================

# ==============================================================================
# Design
# ==============================================================================

LHS_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME     = lhs_core
export DESIGN_NICKNAME = lhs_core
export SDC_FILE        = $(LHS_SYN_DIR)/lhs_core.sdc

# The layout starts from the synthesized netlist, which the caller names in
# SYNTH_NETLIST_FILES, so the flow's own synthesis only copies it.
export VERILOG_FILES  ?= $(SYNTH_NETLIST_FILES)

# ==============================================================================
# Macros
# ==============================================================================

# The central controller holds no SRAM macro, because none of its arrays
# is over 4,096 bits.
export GDS_ALLOW_EMPTY = fake.*

# ==============================================================================
# Corners
# ==============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# ==============================================================================
# Floorplan and placement
# ==============================================================================

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# The 24 link bundles give over 15,000 pins, more than every second track of
# the core's edge holds, so pins may take every track.
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# ==============================================================================
# Reports
# ==============================================================================

# Slack of each corner and the count of unrouted nets, for syn/check_layout.py
export POST_FINAL_REPORT_TCL = $(LHS_SYN_DIR)/corner_report.tcl

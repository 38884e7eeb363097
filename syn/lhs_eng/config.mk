# =============================================================================
# config.mk
# Layout settings for one partition engine
# =============================================================================

# ==============================================================================
# Design
# ==============================================================================

LHS_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME     = lhs_eng
export DESIGN_NICKNAME = lhs_eng
export SDC_FILE        = $(LHS_SYN_DIR)/lhs_eng.sdc

# The layout starts from the synthesized netlist, which the caller names in
# SYNTH_NETLIST_FILES, so the flow's own synthesis only copies it.
export VERILOG_FILES  ?= $(SYNTH_NETLIST_FILES)

# ==============================================================================
# Macros
# ==============================================================================

# Seed memory: two fakeram_256x64. Mask memory: one fakeram7_64x256.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ==============================================================================
# Corners
# ==============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ==============================================================================
# Floorplan and placement
# ==============================================================================

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# ==============================================================================
# Reports
# ==============================================================================

# Slack of each corner and the count of unrouted nets, for syn/check_layout.py
export POST_FINAL_REPORT_TCL = $(LHS_SYN_DIR)/corner_report.tcl

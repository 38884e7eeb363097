# =============================================================================
# tools.mk
# Tool commands for lint, elaboration checks and simulation
# =============================================================================

# ==============================================================================
# Tools
# ==============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
GATESYN   ?= gatesyn

# ==============================================================================
# Lint
# ==============================================================================

# $(1) file list, $(2) top module, $(3) parameter overrides as -GNAME=VALUE
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall --timescale 1ns/1ps \
                 rtl/lint/lhs_lint.vlt -F $(1) -F rtl/macros/files.f \
                 --top-module $(2) $(3)

LINT_SLANG     = $(SLANG) --quiet -f rtl/lint/lhs_lint_slang.f \
                 -F $(1) -F rtl/macros/files.f --top $(2) $(3)

# ==============================================================================
# Elaboration check
# ==============================================================================

# Latches, combinational loops, undriven and multiply driven nets are refused.
# The clock gate is the one intended latch and stays a black box, and the
# SRAM macro models are read as port-only black boxes.
ELAB_CHECK     = $(GATESYN) lint --top $(2) --rules chip --no-latches \
                 --blackbox lhs_clk_gate \
                 $(foreach m,$(wildcard rtl/macros/*.sv),--ours $(m)) \
                 --empty-blackboxes $(3) -F $(1)

# ==============================================================================
# Simulation
# ==============================================================================

# dv/run_tests.py runs every test through this script
SIM_SCRIPT     = tools/sim.sh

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

# ==============================================================================
# Synthesis
# ==============================================================================

# ASAP7 slow corner at the regular threshold voltage. The macro libraries
# come last, because the first library read sets the units.
FLOW_HOME        ?= /opt/orfs/flow
ASAP7_LIB_DIR    ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_THREADS    ?= 4
SYNTH_CELL_LIBS   = $(addprefix $(ASAP7_LIB_DIR)/, \
                      asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                      asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                      asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                      asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                      asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS  = $(addprefix $(ASAP7_LIB_DIR)/, \
                      fakeram_256x64.lib \
                      fakeram7_64x256.lib)

# $(1) top module, $(2) file list, $(3) constraints, $(4) output folder.
# The netlist and the full log go to $(4), and the summary is printed.
SYNTH_BLOCK = mkdir -p $(4) && rm -f $(4)/$(1).v && \
              $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) \
                $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(4)/synth.log 2>&1; \
              status=$$?; \
              grep -e '\[FLOW-040\]' $(4)/synth.log; \
              sed -n -e '/^=== Results/,/^=== Cell usage/p' $(4)/synth.log | sed -e '$$d'; \
              [ $$status -eq 0 ] && [ -s $(4)/$(1).v ]

# ==============================================================================
# Layout
# ==============================================================================

# The stock OpenROAD flow, with laypnr in place of openroad, from the
# netlist that SYNTH_BLOCK wrote.
LAYPNR      ?= laypnr
PNR_THREADS ?= 4

# $(1) layout config, $(2) netlist, $(3) output folder. The flow's outputs
# and its log pnr.log go to $(3), and the end of the log is printed.
PNR_BLOCK = mkdir -p $(3) && cd $(3) && \
            MAKEFLAGS= make -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath $(1)) \
              SYNTH_NETLIST_FILES=$(abspath $(2)) \
              OPENROAD_EXE=$$(command -v $(LAYPNR)) \
              NUM_CORES=$(PNR_THREADS) > pnr.log 2>&1; \
            status=$$?; tail -n 25 pnr.log; exit $$status

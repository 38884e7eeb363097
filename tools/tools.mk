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

# $(1) file list, $(2) top module, $(3) parameter overrides as -GNAME=VALUE.
# The data-flow optimizer is off. Its cycle breaking took 70 % of the lint
# of lhs_top, and without it the lint gives the same warnings, waivers
# applied or not, except that the waived SYNCASYNCNET names more nets.
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall -fno-dfg --timescale 1ns/1ps \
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

# $(1) top module, $(2) file list, $(3) constraints, $(4) output folder,
# $(5) units that keep their ports (none by default). The netlist and the
# full log go to $(4), and the summary is printed.
# results.txt holds the cell and register counts and the run time, one
# name and value a line, for the layout report check.
SYNTH_BLOCK = mkdir -p $(4) && rm -f $(4)/$(1).v $(4)/results.txt && \
              /usr/bin/time -o $(4)/synth.time -f '%e' \
              env SYNTH_UNIT_BORDERS='$(strip $(5))' \
              $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) \
                $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(4)/synth.log 2>&1; \
              status=$$?; \
              grep -e '\[FLOW-040\]' $(4)/synth.log; \
              sed -n -e '/^=== Results/,/^=== Cell usage/p' $(4)/synth.log | sed -e '$$d'; \
              [ $$status -eq 0 ] && [ -s $(4)/$(1).v ] && \
              { sed -n -e '/^=== Results/,/^=== /s/^\(cells\|registers\|area\) \([0-9.]*\)$$/\1 \2/p' \
                  $(4)/synth.log; echo "seconds $$(cat $(4)/synth.time)"; } > $(4)/results.txt

# $(1) top module, $(2) file list, $(3) constraints, $(4) output folder,
# $(5) modules kept apart. The cells and registers of each kept module are
# printed, and the netlist is for this report alone.
SYNTH_UNITS = mkdir -p $(4) && \
              SYNTH_KEEP_UNITS='$(5)' $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) \
                $(SYNTH_THREADS) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(4)/synth.log 2>&1 && \
              python3 tools/unit_counts.py $(4)/synth.log | tee $(4)/units.txt

# ==============================================================================
# Layout
# ==============================================================================

# The stock OpenROAD flow, with laypnr in place of openroad, from the
# netlist that SYNTH_BLOCK wrote. The netlist and the constraints are put in
# place as the flow's synthesis results and named to make with -o, so the
# flow's own synthesis never runs and each call starts at the floorplan.
LAYPNR      ?= laypnr
PNR_THREADS ?= 4

# $(1) layout config, $(2) netlist, $(3) constraints, $(4) output folder,
# $(5) design name. The flow's folders and its log pnr.log go to $(4), and
# the end of the log is printed.
PNR_RESULTS = $(abspath $(4))/results/asap7/$(5)/base
PNR_BLOCK = rm -rf $(4) && mkdir -p $(PNR_RESULTS) && \
            cp $(2) $(PNR_RESULTS)/1_2_yosys.v && \
            cp $(3) $(PNR_RESULTS)/1_2_yosys.sdc && \
            cd $(4) && \
            MAKEFLAGS= /usr/bin/time -o pnr.time -f '%e' \
              make -f $(FLOW_HOME)/Makefile \
              -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
              DESIGN_CONFIG=$(abspath $(1)) \
              WORK_HOME=$(abspath $(4)) \
              SYNTH_NETLIST_FILES=$(abspath $(2)) \
              OPENROAD_EXE=$$(command -v $(LAYPNR)) \
              NUM_CORES=$(PNR_THREADS) > pnr.log 2>&1; \
            status=$$?; tail -n 5 pnr.log; exit $$status

# ==============================================================================
# Equivalence
# ==============================================================================

# tools/equiv.py proves a routed netlist equal to a word-level reference that
# gatesyn writes from the RTL, with the synthesis stages as hints, either
# whole or, where units are named, as a chain: the synthesized netlist against
# the routed one, the top with the units as black boxes, and each unit alone.
# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so each proof runs in its own real folder with its inputs one folder
# below. Only exit 0 passes. A register that no reset sets holds a value that
# the RTL leaves open, so the checker may pick it once the reset is seen.
# With several clocks the pulse and crossing guard is off, so glitches and
# crossings are left to the timing and the link's own checks.
EQCHECK            ?= eqcheck
EQ_THREADS         ?= 4
EQ_WALL_S          ?= 3600
EQ_RESET_CYCLES    ?= 4
EQ_UNSET_REGISTERS ?= chosen_after_reset
EQ_LIBS             = $(SYNTH_CELL_LIBS)
EQ_PHYS_CELLS       = TAPCELL* FILLER* DECAP*

# $(1) top, $(2) file list, $(3) routed netlist, $(4) synthesis stages,
# $(5) clock ports, $(6) output folder, $(7) active-low reset ports, held low
# at the start so both designs begin from their reset state, $(8) synthesized
# netlist, $(9) units kept apart in it (none for a whole proof). Each proof's
# job and logs go to a folder of $(6), with results.txt, exit_status and
# eq.time beside them.
EQ_BLOCK = python3 tools/equiv.py --top $(1) --file-list $(2) --file-list rtl/macros/files.f \
             --routed $(3) --stages $(4) --out $(6) --clock $(5) \
             $(if $(strip $(7)),--reset $(7)) \
             $(if $(strip $(9)),--netlist $(8) --units $(9)) \
             --blackbox $(foreach m,$(wildcard rtl/macros/*.sv),$(basename $(notdir $(m)))) \
             --lib $(EQ_LIBS) --ignore $(foreach c,$(EQ_PHYS_CELLS),'$(c)') \
             --reset-cycles $(EQ_RESET_CYCLES) --unset-registers $(EQ_UNSET_REGISTERS) \
             --threads $(EQ_THREADS) --wall $(EQ_WALL_S) \
             --gatesyn $(GATESYN) --eqcheck $(EQCHECK)

# ==============================================================================
# Gate-level simulation
# ==============================================================================

# The synthesized netlists run in Poppy from X, with the kit's cell models
# and without their timing. The macros keep the project's own models.
POPPY            ?= poppy
GATE_CELL_MODELS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

# $(1) file list, $(2) netlists, $(3) top, $(4) run folder, $(5) plusargs.
# The log goes to $(4)/sim.log and its last lines are printed. A run passes
# when the simulator exits 0 and the log ends with PASS.
GATE_SIM = mkdir -p $(4) && \
           /usr/bin/time -o $(4)/sim.time -f '%e' \
           $(POPPY) sim --timescale 1ns/1ps -nospecify \
             $(foreach m,$(GATE_CELL_MODELS),-v $(m)) \
             $(foreach n,$(2),$(abspath $(n))) -F $(1) --top $(3) --seed 1 +seed=1 $(5) \
             > $(4)/sim.log 2>&1; \
           sim_status=$$?; tail -n 4 $(4)/sim.log; echo "seconds $$(cat $(4)/sim.time)"; \
           [ $$sim_status -eq 0 ] && grep -q '^TEST PASSED' $(4)/sim.log

# ==============================================================================
# Tools that the checks of CI need
# ==============================================================================

# Commands that no package installs. .ci/run fails if one is missing.
CI_TOOLS = $(GATESYN) $(POPPY)

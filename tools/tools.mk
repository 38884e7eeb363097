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
# results.txt holds the cell and register counts and the run time, one
# name and value a line, for the layout report check.
SYNTH_BLOCK = mkdir -p $(4) && rm -f $(4)/$(1).v $(4)/results.txt && \
              /usr/bin/time -o $(4)/synth.time -f '%e' \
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

# eqcheck proves the routed netlist equal to a word-level reference that
# gatesyn writes from the RTL, with the synthesis stages as hints. It refuses
# inputs in its working folder and paths through symbolic links, so it runs
# in the real output folder with its inputs one folder below. Only exit 0
# passes. With several clocks the pulse and crossing guard is off, so glitches
# and crossings are left to the timing and the link's own checks.
EQCHECK        ?= eqcheck
EQ_THREADS     ?= 4
EQ_WALL_S      ?= 3600
EQ_RESET_CYCLES ?= 4
EQ_LIBS         = $(SYNTH_CELL_LIBS)
EQ_PHYS_CELLS   = TAPCELL* FILLER* DECAP*

comma := ,
empty :=
space := $(empty) $(empty)
EQ_LIST = $(subst $(space),$(comma) ,$(foreach w,$(1),'$(w)'))

# $(1) top, $(2) file list, $(3) routed netlist, $(4) synthesis stages,
# $(5) clock ports, $(6) output folder, $(7) active-low reset ports, held
# low at the start so both designs begin from their reset state. The job, the logs and report.json go
# to $(6), and the last lines of the log are printed.
EQ_BLOCK = out=$(abspath $(6)); rm -rf $$out && mkdir -p $$out/in && \
           cp $(3) $$out/in/net.v && cp -r $(4) $$out/in/stages && \
           $(GATESYN) ref --top $(1) --threads $(EQ_THREADS) \
             $(foreach m,$(wildcard rtl/macros/*.sv),--blackbox $(basename $(notdir $(m)))) \
             --findings $$out/in/findings.txt -o $$out/in/ref.v \
             -F $(2) -F rtl/macros/files.f > $$out/ref.log 2>&1 && \
           { echo "input_paths:"; \
             echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
             echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
             echo "verilog_design1_top: '$(1)'"; \
             echo "verilog_design2_top: '$(1)'"; \
             echo "liberty_files: [$(call EQ_LIST,$(EQ_LIBS))]"; \
             echo "mode: replace"; \
             echo "golden_x: free"; \
             echo "coarse_cells: true"; \
             echo "clock: [$(call EQ_LIST,$(5))]"; \
             echo "control_rule: off"; \
             echo "reset: {$(subst @, ,$(subst $(space),$(comma) ,$(foreach r,$(7),$(r):@0)))}"; \
             echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
             echo "ignored_cells: [$(call EQ_LIST,$(EQ_PHYS_CELLS))]"; \
             echo "hints: ['in/stages']"; \
             echo "threads: $(EQ_THREADS)"; \
             echo "budget_wall_s: $(EQ_WALL_S)"; \
             echo "report_json: report.json"; \
             echo "log_file: eqcheck.full.log"; \
           } > $$out/job.yaml && \
           cd $$out && /usr/bin/time -o eq.time -f '%e' \
             $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
           status=$$?; echo $$status > $$out/exit_status; tail -n 3 $$out/eqcheck.log; \
           echo "equivalence exit $$status"; exit $$status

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

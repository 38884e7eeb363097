# =============================================================================
# Makefile
# Lint, test and elaboration targets
# =============================================================================

include tools/tools.mk

BUILD_DIR ?= build
SIM       ?= default
JOBS      ?= $(shell nproc)

# A file holding the number of runs that test and coverage keep going at
# once, at most JOBS, read again before each start. CI changes it as the
# steps beside them end.
JOBS_FROM ?=
JOBS_OPTION = $(if $(JOBS_FROM),--jobs-from $(JOBS_FROM))

# Wall-clock limit of one test run, in seconds. A run past it fails.
TEST_TIMEOUT ?= 900

# Soak seeds that test and coverage leave to make soak, because each takes
# up to about 20 minutes under Verilator and the two others cover the same
# traffic in CI
SOAK_OUTSIDE_CI ?= top_soak.s3 top_soak.s4

# ==============================================================================
# Builds and wrapper configurations
# ==============================================================================

# Shipped builds as top:file-list
BUILDS        = lhs_top:rtl/lhs_top.f lhs_core:rtl/lhs_core.f lhs_eng:rtl/lhs_eng.f

# Wrappers checked alone, as top[:NAME=VALUE,...]
COMMON_TOPS   = lhs_sync lhs_reset_sync lhs_hs_sync lhs_hs_sync_src lhs_hs_sync_dst \
                lhs_link_resync lhs_link_fifo_wr lhs_link_fifo_rd lhs_clk_gate \
                lhs_ram_sp lhs_ram_sp:DEPTH=512,WIDTH=64 lhs_ram_sp:DEPTH=64,WIDTH=256

# The clock gate is a black box in the elaboration check, so it is no top there
COMMON_ELAB   = $(filter-out lhs_clk_gate,$(COMMON_TOPS))

# ==============================================================================
# Check loop
# ==============================================================================

# $(1) kind (lint or elab), $(2) log folder, $(3) list of top:argument words,
# $(4) command for one word with $$top, $$list and $$params set. The words
# run JOBS at a time, each writing its outcome to a status file. Prints one
# line per word in list order and ends with the pass and fail counts. A word
# that leaves no status file fails.
define CHECK_WORD
top=$${word%%:*}; rest=$${word#*:}; [ "$$rest" = "$$word" ] && rest=; \
label=$$top; case "$$rest" in *=*) label="$$top $$rest";; esac; \
log=$(2)/$$(echo $$label | tr ' ,=' '___').log
endef

define run_checks
	@mkdir -p $(2) && rm -f $(2)/*.status; index=0; \
	for word in $(3); do \
	  index=$$((index + 1)); \
	  ( $(CHECK_WORD); \
	    if ( $(4) ) > $$log 2>&1; then echo PASS; else echo FAIL; fi > $(2)/$$index.status ) & \
	  [ $$((index % $(JOBS))) -ne 0 ] || wait; \
	done; wait; \
	passed=0; failed=0; index=0; \
	for word in $(3); do \
	  index=$$((index + 1)); $(CHECK_WORD); \
	  if [ "$$(cat $(2)/$$index.status 2>/dev/null)" = PASS ]; then \
	    echo "PASS  $(1) $$label"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL  $(1) $$label  (see $$log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

# Waivers live in rtl/lint only, each with its reason. The folders searched
# are those that the build's file list names.
NO_INLINE_WAIVERS = folders=$$(sed -e 's/^-F *//' $$list | xargs -n1 dirname | \
                      sed -e "s|^|$$(dirname $$list)/|" | sort -u); \
                    if grep -rn --include='*.sv' --include='*.svh' -e 'lint_off' $$folders; then \
                      echo "inline lint waivers found: move them to rtl/lint with a reason"; \
                      false; \
                    fi

# Every RTL file of the build's folders is formatted as rtl/lint/verible.flags
# sets. The constant tables are left as their generator writes them.
FORMATTER       = verible-verilog-format --flagfile=rtl/lint/verible.flags
RTL_SOURCES     = find $$folders \( -name '*.sv' -o -name '*.svh' \) ! -name 'lhs_tables_pkg.sv'
FORMAT_CHECK    = folders=$$(sed -e 's/^-F *//' $$list | xargs -n1 dirname | \
                    sed -e "s|^|$$(dirname $$list)/|" | sort -u); \
                  $(FORMATTER) --verify --inplace $$($(RTL_SOURCES))

# Every synchronizer input of the build is driven by a flop, a port or a
# constant, never by logic that could pulse while its inputs settle
SYNC_CHECK      = python3 rtl/lint/sync_inputs.py --top $$top --file-list $$list \
                    --file-list rtl/macros/files.f --out $(BUILD_DIR)/lint/sync_$$top

PARAMS_OF_REST  = params=$$(echo $$rest | tr ',' ' ' | sed -e 's/\([^ ]*=[^ ]*\)/-G\1/g')
BUILD_CMD_LINT  = list=$$rest; $(NO_INLINE_WAIVERS) && ( $(FORMAT_CHECK) ) && \
                  $(call LINT_VERILATOR,$$list,$$top,) && \
                  $(call LINT_SLANG,$$list,$$top,) && \
                  $(SYNC_CHECK)
COMMON_CMD_LINT = $(PARAMS_OF_REST); \
                  $(call LINT_VERILATOR,rtl/lhs_common.f,$$top,$$params) && \
                  $(call LINT_SLANG,rtl/lhs_common.f,$$top,$$params)
BUILD_CMD_ELAB  = list=$$rest; $(call ELAB_CHECK,$$list,$$top,)
COMMON_CMD_ELAB = $(PARAMS_OF_REST); \
                  $(call ELAB_CHECK,rtl/lhs_common.f,$$top,$$params)

# ==============================================================================
# Targets
# ==============================================================================

.PHONY: help tools-check lint format lint-common test soak elab elab-common clean

help:
	@echo "Targets:"
	@echo "  lint          formatting, Verilator -Wall, slang and the synchronizer input"
	@echo "                check on every shipped build"
	@echo "  lint-common   the same on each wrapper of rtl/common alone"
	@echo "  format        format the RTL as rtl/lint/verible.flags sets"
	@echo "  tools-check   fail if a tool that the checks need is not on PATH"
	@echo "  test          every test of dv/**/tests.list (SIM=verilator for Verilator,"
	@echo "                TESTS=regex to filter by name, SEED=n to override the seeds)"
	@echo "  soak          the soak seeds that test and coverage leave out (SOAK_OUTSIDE_CI),"
	@echo "                outside CI (SIM=verilator for Verilator with coverage)"
	@echo "  elab          elaboration check of every shipped build: no latch but the"
	@echo "                clock gate, no loop, no undriven or multiply driven net"
	@echo "  elab-common   the same on each wrapper alone"
	@echo "  coverage      every test under Verilator with coverage, from COVER_START_STATE"
	@echo "                (zero or random), then line, branch and cover-point figures"
	@echo "                against 90 % per module"
	@echo "  mutants       the mutants of dv/mutants/mutants.csv in MUTANT_UNITS"
	@echo "  synth         synthesis of lhs_eng, lhs_core and lhs_top at the ASAP7 slow corner"
	@echo "  synth-units   cells and registers of each unit of lhs_core"
	@echo "  pnr           layout and equivalence check of lhs_eng and lhs_core, then the"
	@echo "                layout report check"
	@echo "  gates         the synthesized netlists from X and in a top-level test"
	@echo "  grade         stuck-at and transition-fault grading of lhs_sched"
	@echo "  model         the Murphi models of the link protocols"
	@echo "  formal        the SymbiYosys proofs of dv/formal (FORMAL_PROOFS)"
	@echo "  utilization   the utilization target over 200,000 central cycles (outside CI)"
	@echo "  clean         remove $(BUILD_DIR)"
	@echo "Builds: $(foreach b,$(BUILDS),$(firstword $(subst :, ,$(b))))"
	@echo "Outputs go to BUILD_DIR ($(BUILD_DIR)). Tool commands are in tools/tools.mk."

# The findings of the synchronizer input check are repeated below the summary
lint:
	$(call run_checks,lint,$(BUILD_DIR)/lint,$(BUILDS),$(BUILD_CMD_LINT)) || \
	  { grep -h -e '^sync input:' -e '^sync check:' $(BUILD_DIR)/lint/*.log; false; }

# Fails when a tool that the checks need is not on PATH
tools-check:
	@status=0; for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null 2>&1 || { echo "FAIL  $$tool is not on PATH"; status=1; }; \
	done; exit $$status

format:
	$(FORMATTER) --inplace $$(folders="rtl/common rtl/core rtl/eng rtl/top rtl/macros"; $(RTL_SOURCES))

lint-common:
	$(call run_checks,lint,$(BUILD_DIR)/lint-common,$(COMMON_TOPS),$(COMMON_CMD_LINT))

elab:
	$(call run_checks,elab,$(BUILD_DIR)/elab,$(BUILDS),$(BUILD_CMD_ELAB))

elab-common:
	$(call run_checks,elab,$(BUILD_DIR)/elab-common,$(COMMON_ELAB),$(COMMON_CMD_ELAB))

test:
	python3 dv/run_tests.py --sim $(SIM) -j $(JOBS) $(JOBS_OPTION) --timeout $(TEST_TIMEOUT) --out $(BUILD_DIR)/test \
	  --skip '$(SOAK_OUTSIDE_CI)' $(if $(SEED),--seed $(SEED)) '$(TESTS)'

# The soak seeds that CI leaves out, in SIM, with coverage under Verilator
soak:
	python3 dv/run_tests.py --sim $(SIM) -j $(JOBS) \
	  $(if $(filter verilator,$(SIM)),--coverage --timeout $(COVER_TIMEOUT),--timeout $(TEST_TIMEOUT)) \
	  --out $(BUILD_DIR)/soak \
	  --only '$(SOAK_OUTSIDE_CI)' '^top_soak$$'

clean:
	rm -rf $(BUILD_DIR)

# ==============================================================================
# Coverage
# ==============================================================================

# Limits in seconds of one testbench build and of one run, both with coverage
COVER_TIMEOUT ?= 1800
COVER_BUILD_TIMEOUT ?= 5400

# Start state of every flop and memory in coverage runs (random or zero)
COVER_START_STATE ?= random

.PHONY: coverage

coverage:
	@mkdir -p $(BUILD_DIR)/coverage && rm -f $(BUILD_DIR)/coverage/verilator/results.json
	-SIM_START_STATE=$(COVER_START_STATE) python3 dv/run_tests.py --sim verilator --coverage -j $(JOBS) $(JOBS_OPTION) \
	  --timeout $(COVER_TIMEOUT) \
	  --build-timeout $(COVER_BUILD_TIMEOUT) --skip '$(SOAK_OUTSIDE_CI)' \
	  --out $(BUILD_DIR)/coverage $(if $(SEED),--seed $(SEED)) '$(TESTS)'
	@python3 dv/coverage/report.py $(BUILD_DIR)/coverage/verilator -j $(JOBS) \
	  --skip '$(SOAK_OUTSIDE_CI)' --holes $(BUILD_DIR)/coverage/holes.txt > $(BUILD_DIR)/coverage/report.txt; \
	  status=$$?; cat $(BUILD_DIR)/coverage/report.txt; exit $$status

# ==============================================================================
# Mutants
# ==============================================================================

# Units whose own unit tests pass, so their mutants count
MUTANT_UNITS ?= bira common dma eng log mbist pwr regs resp sched sess stim tap

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py -j $(JOBS) --out $(BUILD_DIR)/mutants \
	  --units '$(MUTANT_UNITS)'

# ==============================================================================
# Synthesis, layout and equivalence
# ==============================================================================

SYNTH_BLOCKS  = lhs_eng lhs_core lhs_top
PNR_BLOCKS    = lhs_eng lhs_core
SYN_DIR       = $(BUILD_DIR)/syn

# Clock ports of each laid-out block, for the equivalence check
CLOCKS_lhs_eng  = clk_i tck_i
CLOCKS_lhs_core = clk_i tck_i
RESETS_lhs_eng  = rst_ni por_ni trst_ni
RESETS_lhs_core = rst_ni trst_ni

.PHONY: synth pnr $(addprefix synth-,$(SYNTH_BLOCKS)) $(addprefix pnr-,$(PNR_BLOCKS)) \
        $(addprefix eq-,$(PNR_BLOCKS))
.NOTPARALLEL: synth pnr

synth: $(addprefix synth-,$(SYNTH_BLOCKS))

$(addprefix synth-,$(SYNTH_BLOCKS)): synth-%:
	@$(call SYNTH_BLOCK,$*,rtl/$*.f,syn/$*.sdc,$(SYN_DIR)/$*)

# Cells and registers of each unit of the central controller
CORE_UNITS = lhs_regs lhs_cmd_queue lhs_tap lhs_sched lhs_pwr lhs_sess lhs_sess_row \
             lhs_sess_rec lhs_sess_cred lhs_sess_link lhs_sess_check lhs_sess_rules \
             lhs_dma lhs_dma_rd lhs_dma_buf lhs_dma_wr lhs_dma_stream lhs_log

.PHONY: synth-units

synth-units:
	@$(call SYNTH_UNITS,lhs_core,rtl/lhs_core.f,syn/lhs_core.sdc,$(SYN_DIR)/lhs_core_units,$(CORE_UNITS))

# Units of the central controller that keep their ports through synthesis
# and layout, so the equivalence check proves them one at a time, in this
# order. The engine is proved whole.
UNITS_lhs_eng  =
UNITS_lhs_core = lhs_tap lhs_log lhs_sched lhs_regs lhs_sess_link lhs_pwr lhs_dma lhs_sess \
                 lhs_sess_check

# The netlists that are laid out, apart from those of make synth
PNR_SYN_DIR = $(SYN_DIR)/layout

.PHONY: $(addprefix pnr-synth-,$(PNR_BLOCKS))

# Each block is synthesized, laid out and checked for equivalence, then the
# layout reports of both are read. A block that fails still lets the other
# run, and the report check fails on every figure that is missing.
pnr:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-synth-$$block pnr-$$block eq-$$block || status=1; \
	done; \
	python3 syn/check_layout.py $(SYN_DIR) $(PNR_BLOCKS) || status=1; \
	exit $$status

$(addprefix pnr-synth-,$(PNR_BLOCKS)): pnr-synth-%:
	@$(call SYNTH_BLOCK,$*,rtl/$*.f,syn/$*.sdc,$(PNR_SYN_DIR)/$*,$(UNITS_$*))

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@$(call PNR_BLOCK,syn/$*/config.mk,$(PNR_SYN_DIR)/$*/$*.v,syn/$*.sdc,$(SYN_DIR)/pnr/$*,$*)

$(addprefix eq-,$(PNR_BLOCKS)): eq-%:
	@$(call EQ_BLOCK,$*,rtl/$*.f,$(SYN_DIR)/pnr/$*/results/asap7/$*/base/6_final.v,\
	  $(PNR_SYN_DIR)/$*/stages,$(CLOCKS_$*),$(SYN_DIR)/eq/$*,$(RESETS_$*),\
	  $(PNR_SYN_DIR)/$*/$*.v,$(UNITS_$*))

# ==============================================================================
# Gate-level simulation
# ==============================================================================

GATE_DIR = $(BUILD_DIR)/gates

.PHONY: gates

# The netlists of lhs_core and lhs_eng, synthesized into GATE_DIR, leave
# reset from X with every control output known, then the top-level plain-mode
# test runs with lhs_core as its synthesized netlist and the engines as RTL.
gates:
	@$(call SYNTH_BLOCK,lhs_eng,rtl/lhs_eng.f,syn/lhs_eng.sdc,$(GATE_DIR)/lhs_eng)
	@$(call SYNTH_BLOCK,lhs_core,rtl/lhs_core.f,syn/lhs_core.sdc,$(GATE_DIR)/lhs_core)
	@status=0; \
	echo "gate reset:"; \
	$(call GATE_SIM,dv/gate/reset.f,$(GATE_DIR)/lhs_core/lhs_core.v $(GATE_DIR)/lhs_eng/lhs_eng.v,\
	  tb_gate_reset,$(GATE_DIR)/reset,) || status=1; \
	echo "gate plain smoke:"; \
	$(call GATE_SIM,dv/gate/top_core.f,$(GATE_DIR)/lhs_core/lhs_core.v,tb,\
	  $(GATE_DIR)/plain_smoke,+TEST=plain_smoke) || status=1; \
	[ $$status -eq 0 ] && echo "gates passed" || { echo "gates FAILED"; exit 1; }

# ==============================================================================
# Fault grading
# ==============================================================================

.PHONY: grade

grade:
	@mkdir -p $(BUILD_DIR)/grade
	python3 dv/grade/transition_selftest.py --work $(BUILD_DIR)/grade
	yosys -q -l $(BUILD_DIR)/grade/yosys.log -p 'script dv/grade/lhs_sched_gates.ys' \
	  -p 'write_verilog -noexpr -noattr -nohex -nodec $(BUILD_DIR)/grade/lhs_sched_gates.v'
	python3 dv/grade/lhs_sched_grade.py $(BUILD_DIR)/grade/lhs_sched_gates.v \
	  --work $(BUILD_DIR)/grade --sim $(SIM) --check-rtl

# ==============================================================================
# Utilization target
# ==============================================================================

# The full 200,000-cycle window of the utilization target. The suite runs
# the same test over 10,000 cycles. A run passes as make test judges it.
UTIL_DIR = $(BUILD_DIR)/utilization

.PHONY: utilization

utilization:
	@mkdir -p $(UTIL_DIR)
	@$(SIM_SCRIPT) $(SIM) $(abspath $(UTIL_DIR)) $(abspath dv/targets/files.f) tb 1 \
	  +TEST=utilization +WINDOW=200000 > $(UTIL_DIR)/run.log 2>&1; status=$$?; \
	grep -e '^\[.*\] utilization' -e '^\[.*\] target utilization' $(UTIL_DIR)/run.log; \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(UTIL_DIR)/run.log && \
	   ! grep -Eq '^(ERROR|FATAL)|^(\[[^]]*\] *)?%(Error|Fatal)' $(UTIL_DIR)/run.log; then \
	  echo "PASS  utilization (log in $(UTIL_DIR)/run.log)"; \
	else \
	  grep -E '^(ERROR|FATAL)' $(UTIL_DIR)/run.log | head -20; \
	  echo "FAIL  utilization (see $(UTIL_DIR)/run.log)"; false; \
	fi

# ==============================================================================
# Protocol models
# ==============================================================================

.PHONY: model

model:
	dv/murphi/run_models.sh $(BUILD_DIR)/model

# ==============================================================================
# Formal proofs
# ==============================================================================

# Each proof is dv/formal/fv_NAME.sby. A proof passes only when SymbiYosys
# ends with PASS, so a counterexample, an undecided or timed-out proof, an
# error or a missing file fails. The proofs run JOBS at a time.
FORMAL_PROOFS ?= lhs_iso lhs_occ lhs_occ_ports lhs_occ_cover lhs_pwr_budget lhs_pwr_grant \
                 lhs_pwr_deep_budget lhs_pwr_deep_grant lhs_pwr_deep_cover \
                 lhs_pwr_unb_acct lhs_pwr_unb_acct_cover lhs_pwr_unb_sess lhs_pwr_unb_sess_cover \
                 lhs_pwr_unb_grant lhs_pwr_unb_order lhs_pwr_unb_ramp lhs_pwr_unb_grant_cover \
                 lhs_bira lhs_bira_wide lhs_bira_found lhs_bira_cover

FORMAL_DIR = $(abspath $(BUILD_DIR))/formal

# Proofs that take longest, started first so that no one of them runs alone
# at the end
FORMAL_FIRST = lhs_pwr_deep_grant lhs_pwr_deep_budget lhs_pwr_deep_cover
FORMAL_ORDER = $(filter $(FORMAL_FIRST),$(FORMAL_PROOFS)) \
               $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))

FORMAL_CMD = test -f dv/formal/fv_$$top.sby && \
             cd dv/formal && sby -f fv_$$top.sby -d $(FORMAL_DIR)/$$top

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR) && rm -f $(FORMAL_DIR)/*.status
	-@$(MAKE) --no-print-directory -j $(JOBS) $(addprefix $(FORMAL_DIR)/,$(addsuffix .status,$(FORMAL_ORDER)))
	@passed=0; failed=0; \
	for top in $(FORMAL_PROOFS); do \
	  if [ "$$(cat $(FORMAL_DIR)/$$top.status 2>/dev/null)" = PASS ]; then \
	    echo "PASS  formal $$top"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL  formal $$top  (see $(FORMAL_DIR)/$$top.log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

$(FORMAL_DIR)/%.status:
	@top=$*; if ( $(FORMAL_CMD) ) > $(FORMAL_DIR)/$*.log 2>&1; then echo PASS > $@; else echo FAIL > $@; fi

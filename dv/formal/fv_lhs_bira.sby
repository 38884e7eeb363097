# =============================================================================
# fv_lhs_bira.sby
# Bounded proof of the repair word
# =============================================================================

# Depth 13 with six fails per memory (FAIL_MAX of the harness): a reset
# cycle, an init, six fails back to back, the four cycles that the last one
# takes to reach the word, and one more step because a clocked assertion
# checks the state of the step before. Every shorter sequence, with gaps,
# inits and reruns between fails, lies within the same bound, and c_bound of
# fv_lhs_bira_cover.sby shows that the sixth fail is checked. Rows and
# failing bits come from the small sets of the harness.

[options]
mode bmc
depth 13
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_bira_props.sv fv_lhs_bira.sv --top fv_lhs_bira
prep -top fv_lhs_bira
async2sync

# The word properties only. The search of MBS-12 has a proof of its own, and
# the assertions inside lhs_bira run in simulation.
chformal -lower
chformal -remove fv_lhs_bira/u_dut.* fv_lhs_bira/*a_found*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/eng/lhs_bira_analyzer.sv
../../rtl/eng/lhs_bira.sv
lhs_bira_props.sv
fv_lhs_bira.sv

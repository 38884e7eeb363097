# =============================================================================
# fv_lhs_bira_found.sby
# Bounded proof that a repair word is found
# =============================================================================

# MBS-12: whenever an allocation of the free spares that the solver offers
# covers every fail, a word is found. Depth 12 with five fails per memory
# (FAIL_MAX), one fewer than fv_lhs_bira.sby, because the step that checks a
# sixth does not finish in the timeout. Rows and failing bits come from the
# small sets of the harness.

[options]
mode bmc
depth 12
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -G FAIL_MAX=5 -DFORMAL lhs_pkg.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_bira_props.sv fv_lhs_bira.sv --top fv_lhs_bira
prep -top fv_lhs_bira
async2sync

chformal -lower
chformal -remove fv_lhs_bira/u_dut.* fv_lhs_bira/*a_covers* fv_lhs_bira/*a_keeps_prior* fv_lhs_bira/*a_free_spares* fv_lhs_bira/*a_prior_if_none* fv_lhs_bira/*a_busy_after_fail* fv_lhs_bira/*a_idle_bound*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/eng/lhs_bira_analyzer.sv
../../rtl/eng/lhs_bira.sv
lhs_bira_props.sv
fv_lhs_bira.sv

# =============================================================================
# fv_lhs_pwr_unb_acct_cover.sby
# Cases that the budget accounting proof reaches
# =============================================================================

# A cut pending over a held total above its budget and its acknowledge, a
# rise, a grant that fills the budget in force and a commit with tokens held.
# Each cover also shows that the assumptions of the harness leave such a
# trace, so the proof is not vacuous.

[options]
mode cover
depth 16
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_sync.sv lhs_hs_sync_dst.sv lhs_pwr_budget.sv fv_lhs_pwr_unb_acct.sv --top fv_lhs_pwr_unb_acct
prep -top fv_lhs_pwr_unb_acct
async2sync
chformal -remove -assert

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/common/lhs_sync.sv
../../rtl/common/lhs_hs_sync_dst.sv
../../rtl/core/lhs_pwr_budget.sv
fv_lhs_pwr_unb_acct.sv

# =============================================================================
# fv_lhs_pwr_unb_acct.sby
# Unbounded proof of the held total against the budget
# =============================================================================

[options]
mode prove
depth 10
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_sync.sv lhs_hs_sync_dst.sv lhs_pwr_budget.sv fv_lhs_pwr_unb_acct.sv --top fv_lhs_pwr_unb_acct
prep -top fv_lhs_pwr_unb_acct
async2sync

# The assertions inside the unit run in simulation
chformal -lower
chformal -remove fv_lhs_pwr_unb_acct/u_dut.*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/common/lhs_sync.sv
../../rtl/common/lhs_hs_sync_dst.sv
../../rtl/core/lhs_pwr_budget.sv
fv_lhs_pwr_unb_acct.sv

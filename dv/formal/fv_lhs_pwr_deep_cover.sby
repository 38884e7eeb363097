# =============================================================================
# fv_lhs_pwr_deep_cover.sby
# Cut, confirmation and ramp cases of the deep proof
# =============================================================================

[options]
mode cover
depth 21
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_sync.sv lhs_hs_sync_dst.sv lhs_pwr_price.sv lhs_pwr_budget.sv lhs_pwr_solve.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv lhs_pwr_pricer.sv lhs_pwr_sess.sv lhs_pwr_commit.sv lhs_pwr.sv lhs_pwr_props.sv fv_lhs_pwr_deep.sv --top fv_lhs_pwr_deep
prep -top fv_lhs_pwr_deep
async2sync

# The properties are proved in fv_lhs_pwr_deep_budget.sby and
# fv_lhs_pwr_deep_grant.sby to the same depth. A cover statement left
# unreached within the depth fails this run.
chformal -lower
chformal -remove -assert

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/common/lhs_sync.sv
../../rtl/common/lhs_hs_sync_dst.sv
../../rtl/core/lhs_pwr_price.sv
../../rtl/core/lhs_pwr_budget.sv
../../rtl/core/lhs_pwr_solve.sv
../../rtl/core/lhs_pwr_grant.sv
../../rtl/core/lhs_pwr_ramp.sv
../../rtl/core/lhs_pwr_pricer.sv
../../rtl/core/lhs_pwr_sess.sv
../../rtl/core/lhs_pwr_commit.sv
../../rtl/core/lhs_pwr.sv
lhs_pwr_props.sv
fv_lhs_pwr_deep.sv

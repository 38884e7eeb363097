# =============================================================================
# fv_lhs_pwr_deep_grant.sby
# Whole grants, raises and a second ramp window
# =============================================================================

[options]
mode bmc
depth 21
timeout 2400

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_sync.sv lhs_hs_sync_dst.sv lhs_pwr_price.sv lhs_pwr_budget.sv lhs_pwr_solve.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv lhs_pwr_pricer.sv lhs_pwr_sess.sv lhs_pwr_commit.sv lhs_pwr.sv lhs_pwr_props.sv fv_lhs_pwr_deep.sv --top fv_lhs_pwr_deep
prep -top fv_lhs_pwr_deep
async2sync

# The assertions inside lhs_pwr run in simulation, and the cover points in
# fv_lhs_pwr_deep_cover.sby
chformal -lower
chformal -remove fv_lhs_pwr_deep/u_dut.*
chformal -remove -cover
chformal -remove fv_lhs_pwr_deep/*a_total_within_acked fv_lhs_pwr_deep/*a_rise_within_force fv_lhs_pwr_deep/*a_ack_fits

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

# =============================================================================
# fv_lhs_pwr_grant.sby
# Bounded proof of whole grants, raises and the ramp
# =============================================================================

[options]
mode bmc
depth 16
timeout 600

[engines]
abc bmc3

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_sync.sv lhs_hs_sync_dst.sv lhs_pwr_price.sv lhs_pwr_budget.sv lhs_pwr_solve.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv lhs_pwr_pricer.sv lhs_pwr_sess.sv lhs_pwr_commit.sv lhs_pwr.sv lhs_pwr_props.sv fv_lhs_pwr.sv --top fv_lhs_pwr
prep -top fv_lhs_pwr
async2sync

# Only the properties of this proof remain. The assertions inside lhs_pwr
# run in simulation.
chformal -lower
chformal -remove fv_lhs_pwr/u_dut.*
chformal -remove fv_lhs_pwr/*a_total_within_acked fv_lhs_pwr/*a_rise_within_force fv_lhs_pwr/*a_ack_fits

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
fv_lhs_pwr.sv

# =============================================================================
# fv_lhs_pwr_deep_budget.sby
# Token total and cut acknowledge past the cut cases
# =============================================================================

[options]
mode bmc
depth 21
timeout 1200

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_sync.sv lhs_hs_sync_dst.sv lhs_pwr_price.sv lhs_pwr_budget.sv lhs_pwr_solve.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv lhs_pwr_pricer.sv lhs_pwr_sess.sv lhs_pwr_commit.sv lhs_pwr.sv lhs_pwr_props.sv fv_lhs_pwr_deep.sv --top fv_lhs_pwr_deep
prep -top fv_lhs_pwr_deep
async2sync

# Of the assertions inside lhs_pwr, the five that fv_lhs_pwr_unb_acct.sby
# assumes of its environment are kept, with the bound on the reservation
# target. The others run in simulation, and the cover points in
# fv_lhs_pwr_deep_cover.sby.
chformal -lower
chformal -remove fv_lhs_pwr_deep/u_dut.* fv_lhs_pwr_deep/u_dut.a_reserve_target_fits %d fv_lhs_pwr_deep/u_dut.a_bound_covers_held %d fv_lhs_pwr_deep/u_dut.a_no_grant_in_cut %d fv_lhs_pwr_deep/u_dut.a_commit_fits %d fv_lhs_pwr_deep/u_dut.u_grant.a_no_grant_when_stopped %d fv_lhs_pwr_deep/u_dut.u_commit.a_apply_outside_cut %d
chformal -remove -cover
chformal -remove fv_lhs_pwr_deep/*a_all_or_nothing fv_lhs_pwr_deep/*a_raise_confirmed fv_lhs_pwr_deep/*a_ramp_window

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

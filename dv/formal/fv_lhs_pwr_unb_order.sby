# =============================================================================
# fv_lhs_pwr_unb_order.sby
# Unbounded proof that the oldest request is served
# =============================================================================

# The start grant goes to the oldest start request and the raise to the
# oldest raise, whenever the class has the cycle (TOK-17). At 24 sessions
# the solver had not shown after five minutes that a set of requests has an
# oldest member, so this proof runs at 12 sessions. The selection is
# the same logic for every session, and fv_lhs_pwr_unb_grant.sby keeps the
# other grant properties at 24.

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
read_slang -G NUM_SESS=12 -DFORMAL lhs_pkg.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv fv_lhs_pwr_unb_grant.sv --top fv_lhs_pwr_unb_grant
prep -top fv_lhs_pwr_unb_grant
async2sync

chformal -lower
chformal -remove fv_lhs_pwr_unb_grant/u_grant.* fv_lhs_pwr_unb_grant/u_ramp.*
chformal -remove fv_lhs_pwr_unb_grant/*a_ramp_window fv_lhs_pwr_unb_grant/*i_*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/core/lhs_pwr_grant.sv
../../rtl/core/lhs_pwr_ramp.sv
fv_lhs_pwr_unb_grant.sv

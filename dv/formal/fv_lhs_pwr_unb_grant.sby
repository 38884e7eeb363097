# =============================================================================
# fv_lhs_pwr_unb_grant.sby
# Unbounded proof of grant selection at 24 sessions
# =============================================================================

# One grant per cycle, on a request, none while grants are stopped, no older
# request of the same class passed over, and the admissions of TOK-17. That
# the oldest request is always served needs the order proof at fewer
# sessions. The ramp has proofs of its own.

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv fv_lhs_pwr_unb_grant.sv --top fv_lhs_pwr_unb_grant
prep -top fv_lhs_pwr_unb_grant
async2sync

# The assertions inside the units run in simulation
chformal -lower
chformal -remove fv_lhs_pwr_unb_grant/u_grant.* fv_lhs_pwr_unb_grant/u_ramp.*
chformal -remove fv_lhs_pwr_unb_grant/*a_start_first fv_lhs_pwr_unb_grant/*a_raise_third
chformal -remove fv_lhs_pwr_unb_grant/*a_ramp_window fv_lhs_pwr_unb_grant/*i_*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/core/lhs_pwr_grant.sv
../../rtl/core/lhs_pwr_ramp.sv
fv_lhs_pwr_unb_grant.sv

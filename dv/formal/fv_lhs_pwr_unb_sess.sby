# =============================================================================
# fv_lhs_pwr_unb_sess.sby
# Unbounded proof of session holdings and raises
# =============================================================================

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_pwr_sess.sv fv_lhs_pwr_unb_sess.sv --top fv_lhs_pwr_unb_sess
prep -top fv_lhs_pwr_unb_sess
async2sync

# The assertions inside the unit run in simulation
chformal -lower
chformal -remove fv_lhs_pwr_unb_sess/u_dut.*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/core/lhs_pwr_sess.sv
fv_lhs_pwr_unb_sess.sv

# =============================================================================
# fv_lhs_pwr_unb_sess_cover.sby
# Cases that the session holding proof reaches
# =============================================================================

# A raise above the price at the last covered divider, a session running
# faster than divider 16 on exactly its price, and a repricing at a commit.
# Each trace starts at reset, so the assumptions of the harness are
# satisfiable. Two sessions are enough to reach every case.

[options]
mode cover
depth 12
timeout 300

[engines]
smtbmc yices

[script]
read_slang -G NUM_SESS=2 -DFORMAL lhs_pkg.sv lhs_pwr_sess.sv fv_lhs_pwr_unb_sess.sv --top fv_lhs_pwr_unb_sess
prep -top fv_lhs_pwr_unb_sess
async2sync
chformal -remove -assert

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/core/lhs_pwr_sess.sv
fv_lhs_pwr_unb_sess.sv

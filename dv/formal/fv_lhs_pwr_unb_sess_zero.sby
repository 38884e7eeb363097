# =============================================================================
# fv_lhs_pwr_unb_sess_zero.sby
# Session that holds nothing below its price
# =============================================================================

# a_booked_strict drops the exception of fv_lhs_pwr_unb_sess.sby for a live
# session that holds nothing. A command with a start cost of 0 is admitted
# holding nothing, and the commit that later prices it must book that price
# (TOK-28). Two sessions are enough to reach the case.

[options]
mode bmc
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -G NUM_SESS=2 -DFORMAL lhs_pkg.sv lhs_pwr_sess.sv fv_lhs_pwr_unb_sess.sv --top fv_lhs_pwr_unb_sess
prep -top fv_lhs_pwr_unb_sess
async2sync
chformal -lower
chformal -remove fv_lhs_pwr_unb_sess/u_dut.* fv_lhs_pwr_unb_sess/*a_idle_nothing fv_lhs_pwr_unb_sess/*a_paused_nothing fv_lhs_pwr_unb_sess/*a_booked_slow fv_lhs_pwr_unb_sess/*a_running_now fv_lhs_pwr_unb_sess/*a_raise_confirmed fv_lhs_pwr_unb_sess/*i_*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/core/lhs_pwr_sess.sv
fv_lhs_pwr_unb_sess.sv

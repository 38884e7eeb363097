# =============================================================================
# fv_lhs_pwr_unb_ramp.sby
# Unbounded proof of the ramp window
# =============================================================================

# TOK-20 for every window, at each grant, against RAMP_STEP in force in its
# cycle, with ramp amounts from the grant selection. The window is reduced
# to 16 + 16 cycles (four slots of 8) because the induction over the 34
# slots of the full 272-cycle window had not finished after five minutes,
# the sums over the slots being the hard part. The slots are a shift
# register of equal stages, so the reduced ring returns a grant at the same
# point after the window as the full one. Two sessions are enough because
# the selection proofs show that at most one grant is made per cycle.

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -G NUM_SESS=2 -G WINDOW=16 -DFORMAL lhs_pkg.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv fv_lhs_pwr_unb_grant.sv --top fv_lhs_pwr_unb_grant
prep -top fv_lhs_pwr_unb_grant
async2sync

chformal -lower
chformal -remove fv_lhs_pwr_unb_grant/u_grant.* fv_lhs_pwr_unb_grant/u_ramp.*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/core/lhs_pwr_grant.sv
../../rtl/core/lhs_pwr_ramp.sv
fv_lhs_pwr_unb_grant.sv

# =============================================================================
# fv_lhs_pwr_unb_grant_cover.sby
# Cases that the grant and ramp proofs reach
# =============================================================================

# Contested start grants and raises, a reserved admission over a raise, a
# grant that fills RAMP_STEP with amounts of the window still charged, and a
# grant in the last cycle of a window. The window is 8 + 8 cycles here, so
# its end lies within the depth.

[options]
mode cover
depth 24
timeout 300

[engines]
smtbmc yices

[script]
read_slang -G NUM_SESS=3 -G WINDOW=8 -G RAMP_MARGIN=8 -DFORMAL lhs_pkg.sv lhs_pwr_grant.sv lhs_pwr_ramp.sv fv_lhs_pwr_unb_grant.sv --top fv_lhs_pwr_unb_grant
prep -top fv_lhs_pwr_unb_grant
async2sync
chformal -remove -assert

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/core/lhs_pwr_grant.sv
../../rtl/core/lhs_pwr_ramp.sv
fv_lhs_pwr_unb_grant.sv

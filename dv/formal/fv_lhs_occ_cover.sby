# =============================================================================
# fv_lhs_occ_cover.sby
# Cases that the launch and capture proof reaches
# =============================================================================

# A launch edge after DEAD_BEFORE cycles, each LOS pulse, a launch period
# restarted by a new divider and by a pause before its edge, and a pause in a
# LOS window. Each cover also shows that the harness leaves such a trace.

[options]
mode cover
depth 40
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DOCC_PORTS -DOCC_COVER lhs_pkg.sv lhs_occ.sv fv_lhs_occ.sv --top fv_lhs_occ
prep -top fv_lhs_occ
async2sync
chformal -remove -assert

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/eng/lhs_occ.sv
fv_lhs_occ.sv

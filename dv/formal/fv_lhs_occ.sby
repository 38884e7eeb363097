# =============================================================================
# fv_lhs_occ.sby
# Unbounded proof of capture pair integrity
# =============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_occ.sv fv_lhs_occ.sv --top fv_lhs_occ
prep -top fv_lhs_occ
async2sync

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/eng/lhs_occ.sv
fv_lhs_occ.sv

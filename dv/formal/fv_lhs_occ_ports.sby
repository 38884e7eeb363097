# =============================================================================
# fv_lhs_occ_ports.sby
# Unbounded proof of the launch and capture rules
# =============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DFORMAL -DOCC_PORTS lhs_pkg.sv lhs_occ.sv fv_lhs_occ.sv --top fv_lhs_occ
prep -top fv_lhs_occ
async2sync

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/eng/lhs_occ.sv
fv_lhs_occ.sv

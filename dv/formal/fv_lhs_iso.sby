# =============================================================================
# fv_lhs_iso.sby
# Unbounded proof of partition isolation
# =============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_sync.sv lhs_iso.sv fv_lhs_iso.sv --top fv_lhs_iso
prep -top fv_lhs_iso
async2sync

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/common/lhs_sync.sv
../../rtl/eng/lhs_iso.sv
fv_lhs_iso.sv

# =============================================================================
# fv_lhs_bira_wide.sby
# Repair word proof over wider row and bit sets
# =============================================================================

# The word properties of fv_lhs_bira.sby with the harness's HAMMING sets,
# in which every row and bit index differs from another in one bit only, so
# a compare that drops any address or bit index bit fails. Each half of the
# word has six failing bits to choose from. Depth 12 checks five fails per
# memory (FAIL_MAX), one fewer than fv_lhs_bira.sby, because the wider sets
# make a sixth too slow to prove.

[options]
mode bmc
depth 12
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -G FAIL_MAX=5 -G HAMMING=1 -DFORMAL lhs_pkg.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_bira_props.sv fv_lhs_bira.sv --top fv_lhs_bira
prep -top fv_lhs_bira
async2sync

# The word properties only. The search of MBS-12 has a proof of its own, and
# the assertions inside lhs_bira run in simulation.
chformal -lower
chformal -remove fv_lhs_bira/u_dut.* fv_lhs_bira/*a_found*

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/eng/lhs_bira_analyzer.sv
../../rtl/eng/lhs_bira.sv
lhs_bira_props.sv
fv_lhs_bira.sv

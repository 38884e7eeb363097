# =============================================================================
# fv_lhs_bira_cover.sby
# Cases that the repair proofs reach
# =============================================================================

# Within the depth of fv_lhs_bira.sby: a word checked after six fails, a
# word that uses both spare rows and both spare IOs, a memory with no word,
# and a rerun that marks bad a spare that the last word took, whose word
# then takes the other spare of that kind.

[options]
mode cover
depth 13
timeout 600
# Traces are kept as witness files only, because writing each as VCD takes
# minutes on this design
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lhs_pkg.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_bira_props.sv fv_lhs_bira.sv --top fv_lhs_bira
prep -top fv_lhs_bira
async2sync

[files]
../../rtl/common/lhs_pkg.sv
../../rtl/common/lhs_assert.svh
../../rtl/eng/lhs_bira_analyzer.sv
../../rtl/eng/lhs_bira.sv
lhs_bira_props.sv
fv_lhs_bira.sv

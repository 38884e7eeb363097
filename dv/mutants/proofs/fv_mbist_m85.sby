# =============================================================================
# fv_mbist_m85.sby
# Memory BIST unit with mutant m85 equal to the original
# =============================================================================

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.csv m85 lhs_mbist.sv lhs_mbist_rep.sv lhs_mbist_march.sv lhs_mbist_cmp.sv lhs_mbist_res.sv lhs_bira.sv lhs_bira_analyzer.sv
read_slang -DSYNTHESIS lhs_pkg.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_mbist_cmp.sv lhs_mbist_march.sv lhs_mbist_res.sv lhs_mbist_rep.sv lhs_mbist.sv --top lhs_mbist
prep -flatten -top lhs_mbist
select -write mbist_regs.txt t:$aldff %x:+[Q] w:* %i
design -reset
exec -expect-return 0 -- python3 fv_regs.py mbist_regs.txt u_gold u_mutant fv_mbist_m85_regs.svh u_rep.loaded_word_q
read_slang -DSYNTHESIS lhs_pkg.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_mbist_cmp.sv lhs_mbist_march.sv lhs_mbist_res.sv lhs_mbist_rep.sv lhs_mbist.sv mutant_lhs_bira_analyzer.sv mutant_lhs_bira.sv mutant_lhs_mbist_cmp.sv mutant_lhs_mbist_march.sv mutant_lhs_mbist_res.sv mutant_lhs_mbist_rep.sv mutant_lhs_mbist.sv fv_mbist_m85_miter.sv --top fv_mbist_m85_miter
prep -flatten -top fv_mbist_m85_miter
select -assert-none t:$dlatch* t:$mem*

[files]
../../../rtl/common/lhs_pkg.sv
../../../rtl/common/lhs_assert.svh
../../../rtl/eng/lhs_bira_analyzer.sv
../../../rtl/eng/lhs_bira.sv
../../../rtl/eng/lhs_mbist_cmp.sv
../../../rtl/eng/lhs_mbist_march.sv
../../../rtl/eng/lhs_mbist_res.sv
../../../rtl/eng/lhs_mbist_rep.sv
../../../rtl/eng/lhs_mbist.sv
../mutants.csv
mutant_copy.py
fv_regs.py
fv_mbist_m85_miter.sv

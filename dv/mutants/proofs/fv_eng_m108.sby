# =============================================================================
# fv_eng_m108.sby
# Link end and memory BIST unit with mutant m108 equal to the original
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
timeout 1800

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.csv m108 lhs_eng_conf.sv lhs_eng_link.sv
read_slang -DSYNTHESIS lhs_pkg.sv lhs_sync.sv lhs_link_resync.sv lhs_link_fifo_rd.sv lhs_link_fifo_wr.sv lhs_eng_conf.sv lhs_eng_link.sv --top lhs_eng_link
prep -flatten -top lhs_eng_link
select -write link_regs.txt t:$*ff* %x:+[Q] w:* %i
design -reset
read_slang -DSYNTHESIS lhs_pkg.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_mbist_cmp.sv lhs_mbist_march.sv lhs_mbist_res.sv lhs_mbist_rep.sv lhs_mbist.sv --top lhs_mbist
prep -flatten -top lhs_mbist
select -write mbist_regs.txt t:$*ff* %x:+[Q] w:* %i
design -reset
exec -expect-return 0 -- python3 fv_regs.py --start !clocked_q link_regs.txt u_gold_link u_mutant_link fv_eng_m108_link_regs.svh u_conf.mbist_open_q
exec -expect-return 0 -- python3 fv_regs.py mbist_regs.txt u_gold_mbist u_mutant_mbist fv_eng_m108_mbist_regs.svh u_res.credit_q
read_slang -DSYNTHESIS lhs_pkg.sv lhs_sync.sv lhs_link_resync.sv lhs_link_fifo_rd.sv lhs_link_fifo_wr.sv lhs_eng_conf.sv lhs_eng_link.sv mutant_lhs_eng_conf.sv mutant_lhs_eng_link.sv lhs_bira_analyzer.sv lhs_bira.sv lhs_mbist_cmp.sv lhs_mbist_march.sv lhs_mbist_res.sv lhs_mbist_rep.sv lhs_mbist.sv fv_eng_m108_miter.sv --top fv_eng_m108_miter
hierarchy -top fv_eng_m108_miter
proc
flatten
memory_map
opt_clean
techmap -map fv_tick_map.v
select -assert-none t:$*dff* t:$dlatch* t:$mem*
prep -top fv_eng_m108_miter

[files]
../../../rtl/common/lhs_pkg.sv
../../../rtl/common/lhs_assert.svh
../../../rtl/common/lhs_sync.sv
../../../rtl/common/lhs_link_resync.sv
../../../rtl/common/lhs_link_fifo_rd.sv
../../../rtl/common/lhs_link_fifo_wr.sv
../../../rtl/eng/lhs_eng_conf.sv
../../../rtl/eng/lhs_eng_link.sv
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
fv_tick_map.v
fv_eng_m108_miter.sv

# =============================================================================
# fv_link_m42.sby
# Link with mutant m42 equal to the original
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 32
timeout 600

[engines]
smtbmc yices

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.csv m42 lhs_link_resync.sv lhs_link_fifo_wr.sv lhs_link_fifo_rd.sv
read_slang -DSYNTHESIS lhs_pkg.sv lhs_sync.sv lhs_link_resync.sv lhs_link_fifo_wr.sv lhs_link_fifo_rd.sv mutant_lhs_link_resync.sv mutant_lhs_link_fifo_wr.sv mutant_lhs_link_fifo_rd.sv fv_link_miter.sv --top fv_link_miter
hierarchy -top fv_link_miter
proc
flatten
memory_map
opt_clean
techmap -map fv_tick_map.v
select -assert-none t:$*dff* t:$dlatch* t:$mem*
prep -top fv_link_miter

[files]
../../../rtl/common/lhs_pkg.sv
../../../rtl/common/lhs_assert.svh
../../../rtl/common/lhs_sync.sv
../../../rtl/common/lhs_link_resync.sv
../../../rtl/common/lhs_link_fifo_wr.sv
../../../rtl/common/lhs_link_fifo_rd.sv
../mutants.csv
mutant_copy.py
fv_link_miter.sv
fv_tick_map.v

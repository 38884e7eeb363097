# =============================================================================
# fv_link_serve_stop.sby
# Served peer stop finds the link pointer clear
# =============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS lhs_pkg.sv lhs_sync.sv lhs_link_resync.sv lhs_link_fifo_wr.sv lhs_link_fifo_rd.sv fv_link_serve_stop.sv --top fv_link_serve_stop
hierarchy -top fv_link_serve_stop
proc
flatten
memory_map
opt_clean
techmap -map fv_tick_map.v
select -assert-none t:$*dff* t:$dlatch* t:$mem*
prep -top fv_link_serve_stop

[files]
../../../rtl/common/lhs_pkg.sv
../../../rtl/common/lhs_assert.svh
../../../rtl/common/lhs_sync.sv
../../../rtl/common/lhs_link_resync.sv
../../../rtl/common/lhs_link_fifo_wr.sv
../../../rtl/common/lhs_link_fifo_rd.sv
fv_link_serve_stop.sv
fv_tick_map.v

lhs_pkg.sv
lhs_tables_pkg.sv
+incdir+.
lhs_sync.sv
lhs_reset_sync.sv
lhs_hs_sync_src.sv
lhs_hs_sync_dst.sv
lhs_hs_sync.sv
lhs_link_resync.sv
lhs_link_fifo_wr.sv
lhs_link_fifo_rd.sv
lhs_ram_sp.sv
lhs_clk_gate.sv

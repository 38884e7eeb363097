-F ../../rtl/lhs_top.f
-F ../../rtl/macros/files.f
+incdir+.
lhs_tb_log_pkg.sv
-F ../common/mbist/files.f
lhs_tb_if.sv
lhs_tb_pkg.sv
tb.sv
../unit/tap/jtag_rbb.c

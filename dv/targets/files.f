-F ../../rtl/lhs_top.f
-F ../../rtl/macros/files.f
+incdir+../top
+incdir+.
+define+LHS_TARGETS
../top/lhs_tb_log_pkg.sv
-F ../common/mbist/files.f
../top/lhs_tb_if.sv
../top/lhs_tb_pkg.sv
lhs_tgt_pkg.sv
../top/tb.sv

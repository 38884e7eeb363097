+define+LHS_GATE
-F ../../rtl/common/files.f
-F ../../rtl/eng/files.f
-F ../../rtl/macros/files.f
../../rtl/top/lhs_top.sv
+incdir+../top
../top/lhs_tb_log_pkg.sv
-F ../common/mbist/files.f
../top/lhs_tb_if.sv
../top/lhs_tb_pkg.sv
../top/tb.sv

+incdir+../../common
+incdir+.
-F ../../../rtl/lhs_eng.f
-F ../../../rtl/macros/files.f
../../top/lhs_tb_log_pkg.sv
-F ../../common/mbist/files.f
tb_lhs_eng.sv

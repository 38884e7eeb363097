+incdir+../../common
+incdir+.
-F ../../../rtl/lhs_eng.f
../../top/lhs_tb_log_pkg.sv
tb_lhs_eng_record.sv

+incdir+../../common
-F ../../../rtl/lhs_eng.f
-F ../../../rtl/macros/files.f
tb_lhs_eng.sv

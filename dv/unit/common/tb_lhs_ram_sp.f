+incdir+../../common
-F ../../../rtl/lhs_common.f
-F ../../../rtl/macros/files.f
tb_lhs_ram_sp.sv

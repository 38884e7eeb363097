+incdir+../../common
-F ../../../rtl/lhs_common.f
tb_lhs_reset_sync.sv

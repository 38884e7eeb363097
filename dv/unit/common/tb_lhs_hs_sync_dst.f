+incdir+../../common
-F ../../../rtl/lhs_common.f
tb_lhs_hs_sync_dst.sv

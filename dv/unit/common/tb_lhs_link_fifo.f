+incdir+../../common
-F ../../../rtl/lhs_common.f
tb_lhs_link_fifo.sv

+incdir+../../common
-F ../../../rtl/lhs_common.f
tb_lhs_clk_gate.sv

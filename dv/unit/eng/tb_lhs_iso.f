+incdir+../../common
-F ../../../rtl/lhs_common.f
../../../rtl/eng/lhs_iso.sv
tb_lhs_iso.sv

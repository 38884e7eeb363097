+incdir+../../common
-F ../../../rtl/lhs_common.f
../../../rtl/eng/lhs_occ.sv
tb_lhs_occ_props.sv
tb_lhs_occ.sv

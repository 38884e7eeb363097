+incdir+../../../rtl/common
../../../rtl/common/lhs_pkg.sv
../../../rtl/eng/lhs_bira_analyzer.sv
../../../rtl/eng/lhs_bira.sv
../../formal/lhs_bira_props.sv
../../formal/lhs_bira_props_bind.sv
tb_lhs_bira.sv

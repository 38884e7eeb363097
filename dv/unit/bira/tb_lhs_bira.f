+incdir+../../../rtl/common
../../../rtl/common/lhs_pkg.sv
../../../rtl/eng/lhs_bira_analyzer.sv
../../../rtl/eng/lhs_bira.sv
tb_lhs_bira.sv

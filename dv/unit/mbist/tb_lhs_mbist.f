+incdir+../../common
+incdir+../../../rtl/common
../../../rtl/common/lhs_pkg.sv
../../../rtl/eng/lhs_bira_analyzer.sv
../../../rtl/eng/lhs_bira.sv
../../../rtl/eng/lhs_mbist_cmp.sv
../../../rtl/eng/lhs_mbist_march.sv
../../../rtl/eng/lhs_mbist_res.sv
../../../rtl/eng/lhs_mbist_rep.sv
../../../rtl/eng/lhs_mbist.sv
../../top/lhs_tb_log_pkg.sv
-F ../../common/mbist/files.f
tb_lhs_mbist.sv

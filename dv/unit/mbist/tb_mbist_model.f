+incdir+../../common
-F ../../../rtl/lhs_common.f
../../top/lhs_tb_log_pkg.sv
-F ../../common/mbist/files.f
tb_mbist_model.sv

+incdir+../../common
+incdir+.
-F ../../../rtl/lhs_common.f
../../../rtl/core/lhs_dma_pkg.sv
../../../rtl/core/lhs_sess_arb.sv
../../../rtl/core/lhs_sess_link.sv
../../../rtl/core/lhs_sess_rules.sv
../../../rtl/core/lhs_sess_check.sv
../../../rtl/core/lhs_sess_cred.sv
../../../rtl/core/lhs_sess_rec.sv
../../../rtl/core/lhs_sess_row.sv
../../../rtl/core/lhs_sess.sv
sess_eng_if.sv
tb_lhs_sess.sv

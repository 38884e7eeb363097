-F ../../../rtl/common/files.f
../../../rtl/core/lhs_pwr_price.sv
../../../rtl/core/lhs_pwr_budget.sv
../../../rtl/core/lhs_pwr_solve.sv
../../../rtl/core/lhs_pwr_grant.sv
../../../rtl/core/lhs_pwr_ramp.sv
../../../rtl/core/lhs_pwr_pricer.sv
../../../rtl/core/lhs_pwr_sess.sv
../../../rtl/core/lhs_pwr_commit.sv
../../../rtl/core/lhs_pwr.sv
+incdir+.
tb_pwr.sv
../../formal/lhs_pwr_props.sv
../../formal/lhs_pwr_props_bind.sv

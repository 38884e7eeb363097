-F ../../../rtl/common/files.f
../../../rtl/core/lhs_pwr_price.sv
../../../rtl/core/lhs_sched.sv
tb_sched.sv

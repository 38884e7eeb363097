-F ../../../rtl/common/files.f
../../../rtl/core/lhs_pwr_price.sv
tb_pwr_price.sv

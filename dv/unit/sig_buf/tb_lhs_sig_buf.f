-F ../../../rtl/lhs_common.f
../../../rtl/eng/lhs_sig_buf.sv
tb_lhs_sig_buf.sv

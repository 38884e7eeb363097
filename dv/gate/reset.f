-F ../../rtl/macros/files.f
../../rtl/common/lhs_pkg.sv
tb_gate_reset.sv

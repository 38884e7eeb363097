-F ../../../rtl/lhs_common.f
-F ../../../rtl/macros/files.f
../../../rtl/eng/lhs_seed_ring.sv
../../../rtl/eng/lhs_stim.sv
tb_lhs_stim.sv

-F ../../rtl/lhs_common.f
-F ../../rtl/macros/files.f
../../rtl/eng/lhs_seed_ring.sv
../../rtl/eng/lhs_stim.sv
../../rtl/eng/lhs_resp_mask.sv
../../rtl/eng/lhs_sig_buf.sv
../../rtl/eng/lhs_resp.sv
tb_galois_dump.sv

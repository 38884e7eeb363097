lhs_iso.sv
lhs_occ.sv
lhs_seed_ring.sv
lhs_resp_mask.sv
lhs_sig_buf.sv
lhs_stim.sv
lhs_resp.sv
lhs_eng_link.sv
lhs_eng_flush.sv
lhs_eng_ctrl.sv
lhs_eng_dbg.sv
lhs_eng.sv

lhs_iso.sv
lhs_occ.sv
lhs_seed_ring.sv
lhs_resp_mask.sv
lhs_sig_buf.sv
lhs_stim.sv
lhs_resp.sv
lhs_eng_conf.sv
lhs_eng_link.sv
lhs_eng_flush.sv
lhs_eng_record.sv
lhs_eng_ctrl.sv
lhs_eng_dbg.sv
lhs_mem_port.sv
lhs_bira_analyzer.sv
lhs_bira.sv
lhs_mbist_cmp.sv
lhs_mbist_march.sv
lhs_mbist_res.sv
lhs_mbist_rep.sv
lhs_mbist.sv
lhs_eng.sv

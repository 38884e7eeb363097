lhs_tap_pkg.sv
lhs_cmd_queue.sv
lhs_regs_pkg.sv
lhs_regs_tables.sv
lhs_regs_irq.sv
lhs_regs_tmpl.sv
lhs_regs.sv
lhs_tap_ctrl.sv
lhs_tap.sv
lhs_pwr_price.sv
lhs_pwr_budget.sv
lhs_pwr_solve.sv
lhs_pwr_grant.sv
lhs_pwr_ramp.sv
lhs_pwr_pricer.sv
lhs_pwr_sess.sv
lhs_pwr_commit.sv
lhs_sched.sv
lhs_pwr.sv
lhs_dma_pkg.sv
lhs_dma_stream.sv
lhs_dma_rd.sv
lhs_dma_buf.sv
lhs_dma_wr.sv
lhs_dma.sv
lhs_log.sv
lhs_sess_arb.sv
lhs_sess_link.sv
lhs_sess_rules.sv
lhs_sess_check.sv
lhs_sess_cred.sv
lhs_sess_rec.sv
lhs_sess_row.sv
lhs_sess.sv
lhs_core.sv

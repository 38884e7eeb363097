// =============================================================================
// lhs_pwr_props_bind.sv
// Token manager properties bound into every instance
// =============================================================================

// The allowance is still reloaded on the fixed grid of TOK-20, so the ramp
// rule is checked per grid window here. The proof checks the rolling rule.
bind lhs_pwr lhs_pwr_props #(
  .NUM_SESS     (NUM_SESS),
  .RAMP_ROLLING (1'b0)
) u_props (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .pwr_level_i       (pwr_level_i),
  .pwr_ack_o         (pwr_ack_o),
  .tables_i          (tables_i),
  .commit_apply_o    (commit_apply_o),
  .budget_in_force_o (budget_in_force_o),
  .admit_o           (admit_o),
  .admit_part_o      (admit_part_o),
  .admit_cmd_o       (admit_cmd_o),
  .rate_req_o        (rate_req_o),
  .rate_msg_o        (rate_msg_o),
  .loaded_i          (loaded_i),
  .rate_done_i       (rate_done_i),
  .rate_done_msg_i   (rate_done_msg_i),
  .stall_i           (stall_i),
  .end_i             (end_i),
  .held_tokens_o     (held_tokens_o)
);

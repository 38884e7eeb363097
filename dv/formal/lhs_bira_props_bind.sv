// =============================================================================
// lhs_bira_props_bind.sv
// Repair analysis properties bound into every instance
// =============================================================================

bind lhs_bira lhs_bira_props #(
  .FAIL_MAX(16)
) u_props (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .init_i      (init_i),
  .prior_i     (prior_i),
  .spare_rows_i(spare_rows_i),
  .spare_ios_i (spare_ios_i),
  .bad_i       (bad_i),
  .fail_valid_i(fail_valid_i),
  .fail_row_i  (fail_row_i),
  .fail_bits_i (fail_bits_i),
  .idle_o      (idle_o),
  .found_o     (found_o),
  .word_o      (word_o)
);

// =============================================================================
// eq_pwr_solve_m111_miter.sv
// Commit solve with free low prices on zero holdings
// =============================================================================

// Copy b takes an unrelated low price on every row whose holding is zero,
// which covers mutant m111 (a paused or idle row's shadow low price).
module eq_pwr_solve_m111_miter
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART
) (
  input logic                              clk,
  input logic                              rst_n,
  input logic                              valid,
  input logic [1:0]                        mode,
  input logic                              allow_pause,
  input logic [ TOTAL_W-1:0]               target,
  input logic [NUM_SESS-1:0][  COST_W-1:0] now,
  input logic [NUM_SESS-1:0][  COST_W-1:0] low_a,
  input logic [NUM_SESS-1:0][  COST_W-1:0] low_free,
  input logic [NUM_SESS-1:0][NUM_SESS-1:0] older,
  output logic mismatch
);
  logic [NUM_SESS-1:0][COST_W-1:0] low_b;
  logic                valid_a, valid_b;
  logic [1:0]          mode_a, mode_b;
  logic [TOTAL_W-1:0]  total_a, total_b;
  logic [NUM_SESS-1:0] throttle_a, throttle_b, pause_a, pause_b;

  lhs_pwr_solve #(.NUM_SESS(NUM_SESS), .MODE_W(2)) u_a (
    .clk_i(clk), .rst_ni(rst_n), .valid_i(valid), .mode_i(mode), .allow_pause_i(allow_pause),
    .target_i(target), .now_i(now), .low_i(low_a), .older_i(older),
    .valid_o(valid_a), .mode_o(mode_a), .total_now_o(total_a), .throttle_o(throttle_a), .pause_o(pause_a));
  lhs_pwr_solve #(.NUM_SESS(NUM_SESS), .MODE_W(2)) u_b (
    .clk_i(clk), .rst_ni(rst_n), .valid_i(valid), .mode_i(mode), .allow_pause_i(allow_pause),
    .target_i(target), .now_i(now), .low_i(low_b), .older_i(older),
    .valid_o(valid_b), .mode_o(mode_b), .total_now_o(total_b), .throttle_o(throttle_b), .pause_o(pause_b));

  // Rows with a zero holding take an unrelated low price in copy b

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      low_b[s] = (now[s] != '0) ? low_a[s] : low_free[s];
    end
  end

  assign mismatch = {valid_a, mode_a, total_a, throttle_a, pause_a} !=
                    {valid_b, mode_b, total_b, throttle_b, pause_b};
endmodule

// =============================================================================
// lhs_pwr_commit.sv
// Token manager commit of the shadow tables
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_commit
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                      commit_pending_i,
  input lhs_tables_t               shadow_i,
  input logic        [LEVEL_W-1:0] level_i,
  input logic                      cut_i,

  // Sessions and their shadow prices
  input logic [NUM_SESS-1:0] live_i,
  input logic [NUM_SESS-1:0] paused_i,
  input logic [NUM_SESS-1:0] shadow_valid_i,

  // Solver run on the shadow prices
  input logic               solve_commit_i,
  input logic [TOTAL_W-1:0] solve_total_i,

  output logic                commit_apply_o,
  output logic                settling_o,
  output logic [BUDGET_W-1:0] shadow_budget_o
);

  localparam int unsigned SETTLE = 5;
  localparam int unsigned SETTLE_W = 3;
  localparam int unsigned COMMIT_LAG = 7;
  localparam int unsigned LAG_W = 3;

  // ===========================================================================
  // Shadow tables and prices
  // ===========================================================================

  logic        [   LAG_W-1:0] commit_age_q;
  logic        [   LAG_W-1:0] shadow_age_q;
  logic        [   LAG_W-1:0] shadow_steady_q;
  logic        [SETTLE_W-1:0] settle_q;
  lhs_tables_t                shadow_last_q;
  logic        [BUDGET_W-1:0] shadow_budget;
  logic                       shadow_change;
  logic                       shadow_ready;
  logic                       commit_apply;

  assign shadow_budget = (shadow_i.level_budget[level_i] < shadow_i.cap) ?
                         shadow_i.level_budget[level_i] : shadow_i.cap;
  assign shadow_change = (shadow_i != shadow_last_q);

  // Shadow prices of every session the commit reprices
  always_comb begin
    shadow_ready = 1'b1;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (live_i[s] && !paused_i[s] && !shadow_valid_i[s]) begin
        shadow_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_age_q    <= '0;
      shadow_age_q    <= '0;
      shadow_steady_q <= '0;
      shadow_last_q   <= '0;
      settle_q        <= '0;
    end else begin
      if (!commit_pending_i) begin
        commit_age_q <= '0;
      end else if (commit_age_q != LAG_W'(COMMIT_LAG)) begin
        commit_age_q <= commit_age_q + LAG_W'(1);
      end
      shadow_last_q <= shadow_i;
      if (shadow_change) begin
        shadow_age_q <= '0;
      end else if (shadow_age_q != LAG_W'(COMMIT_LAG)) begin
        shadow_age_q <= shadow_age_q + LAG_W'(1);
      end
      if (shadow_change || !shadow_ready) begin
        shadow_steady_q <= '0;
      end else if (shadow_steady_q != LAG_W'(COMMIT_LAG)) begin
        shadow_steady_q <= shadow_steady_q + LAG_W'(1);
      end
      if (commit_apply) begin
        settle_q <= SETTLE_W'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  // The decision is registered and applied in the next cycle, unless the
  // level, the shadow tables or a shadow price changed in between. The counts
  // see a change one cycle late, so the decision also checks the tables and
  // prices of its own cycle.
  logic               commit_ok;
  logic               commit_ok_q;
  logic [LEVEL_W-1:0] commit_level_q;

  assign commit_ok = commit_pending_i && !cut_i && (settle_q == '0) &&
                     (commit_age_q == LAG_W'(COMMIT_LAG)) && (shadow_age_q == LAG_W'(COMMIT_LAG)) &&
                     (shadow_steady_q == LAG_W'(COMMIT_LAG)) && !shadow_change && shadow_ready &&
                     solve_commit_i &&
                     (solve_total_i <= TOTAL_W'(shadow_budget));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ok_q    <= 1'b0;
      commit_level_q <= '0;
    end else begin
      commit_ok_q    <= commit_ok && !commit_apply;
      commit_level_q <= level_i;
    end
  end

  assign commit_apply = commit_ok_q && commit_pending_i && !cut_i && (settle_q == '0) &&
                        (level_i == commit_level_q) && !shadow_change && shadow_ready;

  assign commit_apply_o = commit_apply;
  assign settling_o = (settle_q != '0);
  assign shadow_budget_o = shadow_budget;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_apply_when_pending, !commit_apply || commit_pending_i, clk_i, rst_ni)
  `LHS_ASSERT_I(a_apply_outside_cut, !commit_apply || !cut_i, clk_i, rst_ni)
  `LHS_ASSERT(a_settle_after_apply, commit_apply |=> settling_o, clk_i, rst_ni)

endmodule

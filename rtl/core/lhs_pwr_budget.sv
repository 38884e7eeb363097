// =============================================================================
// lhs_pwr_budget.sv
// Power controller budget handshake and budget in force
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_budget
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Power controller pins, asynchronous
  input  logic               pwr_req_i,
  input  logic [LEVEL_W-1:0] pwr_level_i,
  output logic               pwr_ack_o,

  input logic [NUM_LEVELS-1:0][BUDGET_W-1:0] level_budget_i,
  input logic [  BUDGET_W-1:0]               cap_i,
  input logic [   TOTAL_W-1:0]               held_bound_i,
  input logic                                hold_i,

  output logic [ LEVEL_W-1:0] level_o,
  output logic [ LEVEL_W-1:0] level_requested_o,
  output logic [BUDGET_W-1:0] budget_acked_o,
  output logic [BUDGET_W-1:0] budget_in_force_o,
  output logic                cut_o,
  output logic                deciding_o,
  output logic                answer_o
);


  function automatic logic [BUDGET_W-1:0] budget_of(
      input logic [NUM_LEVELS-1:0][BUDGET_W-1:0] level_budget, input logic [BUDGET_W-1:0] cap,
      input logic [LEVEL_W-1:0] level);
    return (level_budget[level] < cap) ? level_budget[level] : cap;
  endfunction

  // ===========================================================================
  // Handshake crossing
  // ===========================================================================

  logic               request;
  logic [LEVEL_W-1:0] request_level;
  logic               answer;
  logic               unused_resp;

  lhs_hs_sync_dst #(
    .WIDTH     (LEVEL_W),
    .RESP_WIDTH(1)
  ) u_handshake (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (pwr_req_i),
    .data_i (pwr_level_i),
    .ack_o  (pwr_ack_o),
    .resp_o (unused_resp),
    .valid_o(request),
    .data_o (request_level),
    .ready_i(answer),
    .resp_i (1'b0)
  );

  // ===========================================================================
  // Rise or cut
  // ===========================================================================

  logic cut_d, cut_q;
  logic [LEVEL_W-1:0] level_d, level_q;
  logic [BUDGET_W-1:0] cut_budget_d, cut_budget_q;
  logic [BUDGET_W-1:0] budget_acked;
  logic [BUDGET_W-1:0] budget_new;

  assign budget_acked = budget_of(level_budget_i, cap_i, level_q);
  assign budget_new   = budget_of(level_budget_i, cap_i, request_level);

  // Tables change at a commit, so decisions wait while hold_i is high
  always_comb begin
    cut_d        = cut_q;
    level_d      = level_q;
    cut_budget_d = cut_budget_q;
    answer       = 1'b0;
    if (request && !hold_i) begin
      if (!cut_q) begin
        if (budget_new >= budget_acked) begin
          answer  = 1'b1;
          level_d = request_level;
        end else begin
          cut_d        = 1'b1;
          cut_budget_d = budget_new;
        end
      end else if (held_bound_i <= TOTAL_W'(cut_budget_q)) begin
        answer  = 1'b1;
        cut_d   = 1'b0;
        level_d = request_level;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q        <= 1'b0;
      level_q      <= '0;
      cut_budget_q <= '0;
    end else begin
      cut_q        <= cut_d;
      level_q      <= level_d;
      cut_budget_q <= cut_budget_d;
    end
  end

  // ===========================================================================
  // Requested level
  // ===========================================================================

  // Loaded while the request is offered, so it shows a cut's level from the
  // same edge as CUT_ACTIVE instead of waiting for the acknowledge
  logic [LEVEL_W-1:0] requested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
    end else if (request) begin
      requested_q <= request_level;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign level_o           = level_q;
  assign level_requested_o = requested_q;
  assign budget_acked_o    = budget_acked;
  assign cut_o             = cut_q;
  assign answer_o          = answer;
  assign deciding_o        = request && !cut_q;
  assign budget_in_force_o = cut_q ? cut_budget_q : budget_acked;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_cut_below_acked, !cut_q || (cut_budget_q < budget_acked), clk_i, rst_ni)
  `LHS_ASSERT_I(a_cut_while_request, !cut_q || request, clk_i, rst_ni)
  `LHS_ASSERT_I(a_answer_fits, !answer || (held_bound_i <= TOTAL_W'(budget_of(
                level_budget_i, cap_i, level_d))), clk_i, rst_ni)
  `LHS_ASSERT(a_cut_until_answer, cut_q && !answer |=> cut_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_requested_settled, request || (requested_q == level_q), clk_i, rst_ni)
  `LHS_ASSERT(a_requested_taken, request |=> requested_q == $past(request_level), clk_i, rst_ni)

endmodule

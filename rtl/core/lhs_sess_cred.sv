// =============================================================================
// lhs_sess_cred.sv
// Seed and expected credits of one row
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_cred
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Session admission and end
  input logic clear_i,
  input logic drop_i,

  // Credit messages of the live session
  input logic        seed_i,
  input logic        exp_i,
  input logic [15:0] count_i,

  // Credits passed on to the memory streams
  input  logic        seed_take_i,
  input  logic        exp_take_i,
  output logic [15:0] seed_cred_o,
  output logic [15:0] exp_cred_o
);

  // ===========================================================================
  // Credit counts
  // ===========================================================================

  // Credits are registered before they are added, because the message comes
  // straight from the far side's FIFO storage, whose path is held to one
  // engine period. A session end in the same cycle drops them.
  logic [15:0] pay_q;
  logic        seed_pend_q;
  logic        exp_pend_q;
  logic [15:0] seed_q;
  logic [15:0] seed_d;
  logic [15:0] exp_q;
  logic [15:0] exp_d;
  logic [15:0] seed_sum;
  logic [15:0] exp_sum;

  assign seed_sum = seed_q + pay_q;
  assign exp_sum  = exp_q + pay_q;

  // A take clears the count, and a registered credit is added after it
  always_comb begin
    seed_d = seed_take_i ? 16'd0 : seed_q;
    exp_d  = exp_take_i ? 16'd0 : exp_q;
    if (seed_pend_q) begin
      seed_d = seed_take_i ? pay_q : seed_sum;
    end
    if (exp_pend_q) begin
      exp_d = exp_take_i ? pay_q : exp_sum;
    end
    if (clear_i || drop_i) begin
      seed_d = '0;
      exp_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_q       <= '0;
      seed_pend_q <= 1'b0;
      exp_pend_q  <= 1'b0;
      seed_q      <= '0;
      exp_q       <= '0;
    end else begin
      pay_q       <= count_i;
      seed_pend_q <= seed_i && !drop_i;
      exp_pend_q  <= exp_i && !drop_i;
      seed_q      <= seed_d;
      exp_q       <= exp_d;
    end
  end

  assign seed_cred_o = seed_q;
  assign exp_cred_o  = exp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_one_kind, !(seed_i && exp_i), clk_i, rst_ni)
  `LHS_ASSERT(a_take_pending, !(seed_take_i && exp_take_i), clk_i, rst_ni)

endmodule

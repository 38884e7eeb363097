// =============================================================================
// lhs_pwr_price.sv
// Two-stage token price of one session
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_price
  import lhs_pkg::*;
#(
  parameter int unsigned KEY_W = 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [  BASE_W-1:0] base_i,
  input logic [FACTOR_W-1:0] factor_i,
  input logic [   DIV_W-1:0] div_i,
  input logic [   KEY_W-1:0] key_i,

  output logic [COST_W-1:0] cost_o,
  output logic [ KEY_W-1:0] key_o
);

  localparam int unsigned BF_W = BASE_W + FACTOR_W;
  localparam int unsigned PRODUCT_W = BF_W + RATE_W;
  localparam int unsigned SCALE_W = 7;

  // ===========================================================================
  // Stage 1: base times factor, rate lookup
  // ===========================================================================

  logic [  BF_W-1:0] bf_q;
  logic [RATE_W-1:0] rate_q;
  logic [ KEY_W-1:0] key1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bf_q   <= '0;
      rate_q <= RATE_TABLE[DIV_MAX];
      key1_q <= '0;
    end else begin
      bf_q   <= BF_W'(base_i) * BF_W'(factor_i);
      rate_q <= rate_of(div_i);
      key1_q <= key_i;
    end
  end

  // ===========================================================================
  // Stage 2: times rate, divide by 128 rounding up
  // ===========================================================================

  logic [PRODUCT_W-1:0] product;
  logic [PRODUCT_W-1:0] rounded;

  assign product = PRODUCT_W'(bf_q) * PRODUCT_W'(rate_q);
  assign rounded = product + PRODUCT_W'((1 << SCALE_W) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_o <= '0;
      key_o  <= '0;
    end else begin
      cost_o <= COST_W'(rounded >> SCALE_W);
      key_o  <= key1_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_rate_in_table, rate_q >= RATE_TABLE[DIV_MAX] && rate_q <= RATE_TABLE[DIV_MIN],
                clk_i, rst_ni)

endmodule

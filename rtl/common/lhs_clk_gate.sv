// =============================================================================
// lhs_clk_gate.sv
// Latch-based clock gate with test enable
// =============================================================================

`include "lhs_assert.svh"

module lhs_clk_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

  logic en_latch;

  // The latch is transparent while the clock is low, so the enable can only
  // change the gated clock between pulses. This is the one latch of the design.
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(test_mode_runs_clock, test_en_i |-> en_latch, clk_i, 1'b1)

endmodule

// =============================================================================
// lhs_sync.sv
// Multi-flop synchronizer for levels and Gray codes
// =============================================================================

`include "lhs_assert.svh"

module lhs_sync #(
  parameter int unsigned             WIDTH       = 1,
  parameter int unsigned             STAGES      = 2,
  parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);

  // Only levels and Gray codes may be passed here: every bit is sampled on
  // its own, so a binary count would arrive torn.
  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (STAGES < 2) begin
      $fatal(1, "lhs_sync needs at least two stages");
    end
  end
`endif

  // Checked from the second edge on, because a synchronizer whose reset is
  // tied off has no defined past at the first edge
  `LHS_ASSERT(output_follows_input, 1'b1 |=> q_o === $past(stage_q[STAGES-2]), clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_reset_sync.sv
// Reset synchronizer with test-mode bypass
// =============================================================================

`include "lhs_assert.svh"

module lhs_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic test_en_i,
  output logic rst_no
);

  logic [STAGES-1:0] stage_q;

  // Assertion is asynchronous, release follows STAGES rising edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  // Scan test drives the reset straight from the pin
  assign rst_no = test_en_i ? rst_ni : stage_q[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (STAGES < 2) begin
      $fatal(1, "lhs_reset_sync needs at least two stages");
    end
  end
`endif

  `LHS_ASSERT(release_is_late, !test_en_i && !$past(stage_q[STAGES-2]) |-> !rst_no, clk_i, rst_ni)

endmodule

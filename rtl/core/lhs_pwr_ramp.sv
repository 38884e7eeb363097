// =============================================================================
// lhs_pwr_ramp.sv
// Rolling ramp allowance over 256 central cycles
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_ramp
  import lhs_pkg::*;
#(
  parameter int unsigned WINDOW      = RAMP_WINDOW,
  parameter int unsigned MARGIN      = 0,
  parameter int unsigned SLOT_CYCLES = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [BUDGET_W-1:0] step_i,
  input logic [  COST_W-1:0] draw_i,

  output logic signed [ COST_W+1:0] allow_o,
  output logic                      busy_o,
  output logic        [TOTAL_W-1:0] spent_o
);

  // A grant is charged to the slot of the cycle after it and returned when
  // the slot SLOTS + 1 later begins, 2 to SLOT_CYCLES + 1 cycles after HOLD,
  // so any HOLD consecutive cycles see every grant made in them still charged.
  localparam int unsigned HOLD = WINDOW + MARGIN;
  localparam int unsigned SLOT_W = $clog2(SLOT_CYCLES);
  localparam int unsigned SLOTS = HOLD / SLOT_CYCLES;
  localparam int unsigned SUM_W = COST_W;

  // The slot counter wraps, and the ring needs two slots
  if ((SLOT_CYCLES & (SLOT_CYCLES - 1)) != 0 || HOLD % SLOT_CYCLES != 0 || SLOTS < 2) begin : g_bad_slots
    $error("ramp hold of %0d cycles in slots of %0d cycles", HOLD, SLOT_CYCLES);
  end

  // ===========================================================================
  // Slot sums
  // ===========================================================================

  // The grant of the last cycle is kept apart in draw_q and left out of the
  // allowance, and busy_o holds off every ramp grant in that cycle, so the
  // grant path ends at draw_q and not in an adder.
  logic [SLOT_W-1:0]            slot_cycle_q;
  logic [COST_W-1:0]            draw_q;
  logic [ SUM_W-1:0]            current_q;
  logic [ SLOTS-1:0][SUM_W-1:0] ring_q;
  logic [ SUM_W-1:0]            spent_q;
  logic                         slot_end;
  logic [ SUM_W-1:0]            current_sum;
  logic [ SUM_W-1:0]            returned;

  assign slot_end    = (slot_cycle_q == SLOT_W'(SLOT_CYCLES - 1));
  assign current_sum = current_q + SUM_W'(draw_q);
  assign returned    = slot_end ? ring_q[SLOTS-1] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_cycle_q <= '0;
      draw_q       <= '0;
      current_q    <= '0;
      ring_q       <= '0;
      spent_q      <= '0;
    end else begin
      slot_cycle_q <= slot_cycle_q + SLOT_W'(1);
      draw_q       <= draw_i;
      spent_q      <= spent_q + SUM_W'(draw_q) - returned;
      if (slot_end) begin
        current_q <= '0;
        ring_q    <= {ring_q[SLOTS-2:0], current_sum};
      end else begin
        current_q <= current_sum;
      end
    end
  end

  // ===========================================================================
  // Allowance
  // ===========================================================================

  // The allowance goes negative when a commit lowers the step below the
  // amount still charged, and nothing fits until enough slots are returned.
  localparam int unsigned ALLOW_W = COST_W + 2;

  assign allow_o = $signed(ALLOW_W'(step_i)) - $signed(ALLOW_W'(spent_q));
  assign busy_o  = (draw_q != '0);
  assign spent_o = TOTAL_W'(spent_q) + TOTAL_W'(draw_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [TOTAL_W-1:0] ring_total;

  always_comb begin
    ring_total = TOTAL_W'(current_q);
    for (int i = 0; i < SLOTS; i++) begin
      ring_total = ring_total + TOTAL_W'(ring_q[i]);
    end
  end

  `LHS_ASSERT_I(a_draw_within_allowance, draw_i == '0 || (!busy_o && $signed({2'b00, draw_i})
                <= allow_o), clk_i, rst_ni)
  `LHS_ASSERT_I(a_spent_is_ring_total, TOTAL_W'(spent_q) == ring_total, clk_i, rst_ni)

endmodule

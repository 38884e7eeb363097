// =============================================================================
// lhs_tap_ctrl.sv
// IEEE 1149.1 TAP controller state machine
// =============================================================================

`include "lhs_assert.svh"

module lhs_tap_ctrl
  import lhs_tap_pkg::*;
(
  input  logic       tck_i,
  input  logic       trst_ni,
  input  logic       tms_i,
  output tap_state_e state_o
);

  tap_state_e state_q;
  tap_state_e state_d;

  always_comb begin
    unique case (state_q)
      TAP_RESET:      state_d = tms_i ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_d = tms_i ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_d = tms_i ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_d = tms_i ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_d = tms_i ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_d = tms_i ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_d = tms_i ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_d = tms_i ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_d = tms_i ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_d = TAP_RESET;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TAP_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  assign state_o = state_q;

  // Five clocks with TMS high reach Test-Logic-Reset from any state
  `LHS_ASSERT(a_tms_reset, !($past(tms_i, 1) && $past(tms_i, 2) && $past(tms_i, 3) && $past
              (tms_i, 4) && $past(tms_i, 5)) || (state_q == TAP_RESET), tck_i, trst_ni)

endmodule

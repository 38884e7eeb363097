// =============================================================================
// lhs_iso.sv
// Partition quiesce, clamp, reset and scan permission
// =============================================================================

`include "lhs_assert.svh"

module lhs_iso
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic por_ni,

  // Engine requests, levels from the engine reset domain
  input logic eng_rst_ni,
  input logic run_req_i,
  input logic abort_req_i,
  input logic release_req_i,

  // Partition sequencing
  output logic quiesce_req_o,
  input  logic quiesce_ack_i,
  output logic clamp_o,
  output logic part_reset_o,

  // Scan and capture enables, before and after the gate
  input  logic                  scan_en_i,
  input  logic [NUM_GROUPS-1:0] shift_en_i,
  input  logic                  capture_full_i,
  input  logic                  capture_half_i,
  output logic                  scan_en_o,
  output logic [NUM_GROUPS-1:0] shift_en_o,
  output logic                  capture_full_o,
  output logic                  capture_half_o,

  // Status
  output iso_state_e state_o,
  output logic       held_o,
  output logic       timeout_o,
  output logic       engine_reset_o,
  output logic       live_o,
  output logic       ack_seen_o,
  output logic       gate_o
);

  // ===========================================================================
  // Timing
  // ===========================================================================

  localparam int unsigned STEP_W = 4;
  localparam logic [STEP_W-1:0] CLAMP_LAST = 4'd3;
  localparam logic [STEP_W-1:0] RESET_LAST = 4'd15;
  localparam logic [STEP_W-1:0] RELEASE_LAST = 4'd3;
  localparam logic [QUIESCE_TO_W-1:0] QUIESCE_LAST = 16'd65534;

  // ===========================================================================
  // Synchronizers
  // ===========================================================================

  // Every engine-side input is held at its safe value by the engine reset, and
  // is resampled here because that reset is asynchronous to por_ni.
  localparam int unsigned SYNC_W = 5;

  logic [SYNC_W-1:0] sync_in;
  logic [SYNC_W-1:0] sync_out;
  logic              eng_alive;
  logic              run_req;
  logic              abort_req;
  logic              release_req;
  logic              ack;

  assign sync_in = {eng_rst_ni, run_req_i, abort_req_i, release_req_i, quiesce_ack_i};

  lhs_sync #(
    .WIDTH(SYNC_W)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(por_ni),
    .d_i   (sync_in),
    .q_o   (sync_out)
  );

  assign eng_alive   = sync_out[4];
  assign run_req     = sync_out[3] & eng_alive;
  assign abort_req   = sync_out[2] & eng_alive;
  assign release_req = sync_out[1] & eng_alive;
  assign ack         = sync_out[0];

  // ===========================================================================
  // State machine
  // ===========================================================================

  iso_state_e                    state_q;
  iso_state_e                    state_d;
  logic       [QUIESCE_TO_W-1:0] wait_q;
  logic       [QUIESCE_TO_W-1:0] wait_d;
  logic                          quiesce_q;
  logic                          quiesce_d;
  logic                          clamp_q;
  logic                          clamp_d;
  logic                          reset_q;
  logic                          reset_d;
  logic                          allow_q;
  logic                          allow_d;
  logic                          timeout_q;
  logic                          timeout_d;
  logic                          eng_reset_q;
  logic                          eng_reset_d;
  logic                          live;
  logic                          to_held;
  logic       [      STEP_W-1:0] step_count;

  assign step_count = wait_q[STEP_W-1:0];

  // A sequence in progress is live; IDLE and HELD are not
  assign live       = (state_q != ISO_IDLE) && (state_q != ISO_HELD);

  // Abort causes other than the timeout
  assign to_held    = live && (abort_req || !eng_alive);

  always_comb begin
    state_d     = state_q;
    wait_d      = wait_q + 1'b1;
    quiesce_d   = quiesce_q;
    clamp_d     = clamp_q;
    reset_d     = reset_q;
    timeout_d   = timeout_q;
    eng_reset_d = eng_reset_q;

    unique case (state_q)
      ISO_IDLE: begin
        wait_d = '0;
        if (run_req) begin
          // A late acknowledge from an earlier request must fall first
          state_d   = ack ? ISO_ACK_WAIT : ISO_QUIESCE;
          quiesce_d = !ack;
        end
      end

      ISO_QUIESCE: begin
        if (!run_req) begin
          state_d = ISO_HELD;
        end else if (ack) begin
          state_d = ISO_CLAMP;
          wait_d  = '0;
          clamp_d = 1'b1;
        end else if (wait_q == QUIESCE_LAST) begin
          state_d   = ISO_HELD;
          timeout_d = 1'b1;
        end
      end

      ISO_CLAMP: begin
        if (!run_req || !ack) begin
          state_d = ISO_HELD;
        end else if (step_count == CLAMP_LAST) begin
          state_d = ISO_READY;
        end
      end

      ISO_READY: begin
        wait_d = '0;
        if (!ack) begin
          state_d = ISO_HELD;
        end else if (!run_req) begin
          state_d = ISO_RESET;
          reset_d = 1'b1;
        end
      end

      ISO_RESET: begin
        if (step_count == RESET_LAST) begin
          state_d = ISO_UNCLAMP;
          wait_d  = '0;
          reset_d = 1'b0;
        end
      end

      ISO_UNCLAMP: begin
        if (step_count == RELEASE_LAST) begin
          state_d = ISO_UNQUIESCE;
          wait_d  = '0;
          clamp_d = 1'b0;
        end
      end

      ISO_UNQUIESCE: begin
        if (step_count == RELEASE_LAST) begin
          state_d   = ISO_ACK_WAIT;
          quiesce_d = 1'b0;
        end
      end

      ISO_ACK_WAIT: begin
        wait_d = '0;
        if (!ack) begin
          state_d = ISO_IDLE;
        end
      end

      ISO_HELD: begin
        wait_d = '0;
        if (release_req) begin
          state_d     = ISO_UNCLAMP;
          reset_d     = 1'b0;
          timeout_d   = 1'b0;
          eng_reset_d = 1'b0;
        end
      end

      default: begin
        state_d = ISO_HELD;
      end
    endcase

    // Abort from any sequence state
    if (to_held) begin
      state_d     = ISO_HELD;
      eng_reset_d = !eng_alive;
    end

    if (state_d == ISO_HELD) begin
      wait_d    = '0;
      quiesce_d = 1'b1;
      clamp_d   = 1'b1;
      reset_d   = 1'b1;
    end
  end

  assign allow_d = (state_d == ISO_READY);

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      state_q     <= ISO_IDLE;
      wait_q      <= '0;
      quiesce_q   <= 1'b0;
      clamp_q     <= 1'b0;
      reset_q     <= 1'b0;
      allow_q     <= 1'b0;
      timeout_q   <= 1'b0;
      eng_reset_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      wait_q      <= wait_d;
      quiesce_q   <= quiesce_d;
      clamp_q     <= clamp_d;
      reset_q     <= reset_d;
      allow_q     <= allow_d;
      timeout_q   <= timeout_d;
      eng_reset_q <= eng_reset_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign quiesce_req_o = quiesce_q;
  assign clamp_o       = clamp_q;
  assign part_reset_o  = reset_q;

  // The acknowledge is checked again here so that its fall gates the
  // enables in the same cycle as the state machine sees it.
  logic gate;

  assign gate           = allow_q & ack;
  assign scan_en_o      = scan_en_i & gate;
  assign shift_en_o     = shift_en_i & {NUM_GROUPS{gate}};
  assign capture_full_o = capture_full_i & gate;
  assign capture_half_o = capture_half_i & gate;

  assign state_o        = state_q;
  assign held_o         = (state_q == ISO_HELD);
  assign timeout_o      = timeout_q;
  assign engine_reset_o = eng_reset_q;
  assign live_o         = live;
  assign ack_seen_o     = ack;
  assign gate_o         = gate;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Single-expression forms, also taken by the formal flow
  `LHS_ASSERT_I(a_allow_needs_clamp, !allow_q || (clamp_q && quiesce_q && !reset_q), clk_i, por_ni)
  `LHS_ASSERT_I(a_allow_only_ready, !allow_q || (state_q == ISO_READY), clk_i, por_ni)
  `LHS_ASSERT_I(a_held_outputs, (state_q != ISO_HELD) || (clamp_q && reset_q && quiesce_q), clk_i,
                por_ni)
  `LHS_ASSERT_I(a_reset_clamped, !reset_q || clamp_q, clk_i, por_ni)
  `LHS_ASSERT_I(a_clamp_quiesced, !clamp_q || quiesce_q, clk_i, por_ni)
  `LHS_ASSERT_I(a_idle_outputs, (state_q != ISO_IDLE) || (!quiesce_q && !clamp_q && !reset_q),
                clk_i, por_ni)
  `LHS_ASSERT_I(a_gate_isolated, !gate || (clamp_q && ack && !reset_q), clk_i, por_ni)

  `LHS_ASSERT(a_clamp_before_allow, $rose(allow_q) |-> $past(clamp_q), clk_i, por_ni)
  `LHS_ASSERT(a_timeout_bound, state_q == ISO_QUIESCE |-> wait_q <= QUIESCE_LAST, clk_i, por_ni)

  // Scan permission at the partition pins
  `LHS_ASSERT_I(
      a_enables_isolated,
      !(scan_en_o || (|shift_en_o) || capture_full_o || capture_half_o) || (quiesce_q && ack && clamp_q && !reset_q),
      clk_i, por_ni)

  // Abort and hold
  `LHS_ASSERT_I(a_abort_held, !$past(to_held)
                || (state_q == ISO_HELD && quiesce_q && clamp_q && reset_q), clk_i, por_ni)
  `LHS_ASSERT_I(a_held_until_release, !$past(state_q == ISO_HELD && !release_req)
                || (state_q == ISO_HELD), clk_i, por_ni)

  // Quiesce timeout
  `LHS_ASSERT_I(a_quiesce_count_start, !(state_q == ISO_QUIESCE && $past(state_q != ISO_QUIESCE)
                ) || (wait_q == '0), clk_i, por_ni)
  `LHS_ASSERT_I(a_quiesce_count_step, !(state_q == ISO_QUIESCE && $past(state_q == ISO_QUIESCE)
                ) || (wait_q == $past(wait_q) + 1'b1), clk_i, por_ni)
  `LHS_ASSERT_I(a_quiesce_count_bound, (state_q != ISO_QUIESCE) || (wait_q <= QUIESCE_LAST), clk_i,
                por_ni)
  `LHS_ASSERT_I(a_quiesce_timeout, !$past
                (state_q == ISO_QUIESCE && wait_q == QUIESCE_LAST && !ack && !to_held && run_req)
                || (state_q == ISO_HELD && timeout_q), clk_i, por_ni)

endmodule

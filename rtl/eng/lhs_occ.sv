// =============================================================================
// lhs_occ.sv
// Shift, launch and capture clock enables
// =============================================================================

`include "lhs_assert.svh"

module lhs_occ
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Capture program and launch kind, stable while a session is live
  input logic           [2:0] dead_before_i,
  input logic           [2:0] dead_after_i,
  input capture_order_e       order_i,
  input launch_e              launch_i,

  // Rate requested by the engine and rate in force
  input  logic  enable_i,
  input  rate_t rate_i,
  output rate_t rate_o,
  output logic  apply_o,

  // Operations: one shift period, launch period or capture window
  input  logic op_valid_i,
  input  logic op_capture_i,
  input  logic op_launch_i,
  output logic take_o,
  output logic period_end_o,
  output logic busy_o,

  // Enables to the partition (through lhs_iso)
  output logic                  scan_en_o,
  output logic [NUM_GROUPS-1:0] shift_en_o,
  output logic                  capture_full_o,
  output logic                  capture_half_o
);

  // ===========================================================================
  // Constant tables
  // ===========================================================================

  // Tables cover every index of their selector, so unused rows read as zero
  localparam int unsigned PHASE_W = 5;
  localparam int unsigned WIN_MAX = 1 << PHASE_W;
  localparam int unsigned DIV_SEL = 4;
  localparam int unsigned NUM_DIVS = 1 << DIV_SEL;

  typedef logic [DIV_MAX-1:0][NUM_GROUPS-1:0] fire_row_t;

  // Groups whose shift enable fires at each phase: group g at floor(g * d / 16)
  function automatic fire_row_t fire_row(input int unsigned div);
    fire_row_t row;
    row = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      row[(g*div)/NUM_GROUPS][g] = 1'b1;
    end
    return row;
  endfunction

  function automatic logic [NUM_DIVS-1:0][DIV_MAX-1:0][NUM_GROUPS-1:0] fire_table();
    logic [NUM_DIVS-1:0][DIV_MAX-1:0][NUM_GROUPS-1:0] table_v;
    table_v = '0;
    for (int unsigned d = DIV_MIN; d <= DIV_MAX; d++) begin
      table_v[d-DIV_MIN] = fire_row(d);
    end
    return table_v;
  endfunction

  localparam logic [NUM_DIVS-1:0][DIV_MAX-1:0][NUM_GROUPS-1:0] FIRE = fire_table();

  // ===========================================================================
  // Capture window program
  // ===========================================================================

  // Each step of the window: full pulse, half pulse, and whether the window
  // may be held before the step (dead cycles and launch pulses only).
  logic [WIN_MAX-1:0] win_full_d;
  logic [WIN_MAX-1:0] win_half_d;
  logic [WIN_MAX-1:0] win_hold_d;
  logic [PHASE_W-1:0] win_last_d;
  logic [WIN_MAX-1:0] win_full_q;
  logic [WIN_MAX-1:0] win_half_q;
  logic [WIN_MAX-1:0] win_hold_q;
  logic [PHASE_W-1:0] win_last_q;

  always_comb begin
    logic [PHASE_W-1:0] first_pair;
    logic [PHASE_W-1:0] second_pair;
    logic [PHASE_W-1:0] pairs_end;
    logic               first_half;
    logic               second_half;
    logic               two_pairs;
    logic               los_full;
    logic               los_half;

    first_half  = (order_i == CAPTURE_HALF) || (order_i == CAPTURE_HALF_FULL);
    two_pairs   = (order_i == CAPTURE_FULL_HALF) || (order_i == CAPTURE_HALF_FULL);
    second_half = (order_i == CAPTURE_FULL_HALF);

    first_pair  = PHASE_W'(dead_before_i);
    second_pair = first_pair + (first_half ? PHASE_W'(3) : PHASE_W'(2));
    pairs_end   = two_pairs ? second_pair + (second_half ? PHASE_W'(3) : PHASE_W'(2)) : second_pair;
    win_last_d  = pairs_end + PHASE_W'(dead_after_i) - 1'b1;

    win_full_d  = '0;
    win_half_d  = '0;
    win_hold_d  = '1;

    // First pair
    if (first_half) begin
      win_half_d[first_pair]      = 1'b1;
      win_half_d[first_pair+5'd2] = 1'b1;
      win_hold_d[first_pair+5'd1] = 1'b0;
      win_hold_d[first_pair+5'd2] = 1'b0;
    end else begin
      win_full_d[first_pair]      = 1'b1;
      win_full_d[first_pair+5'd1] = 1'b1;
      win_hold_d[first_pair+5'd1] = 1'b0;
    end

    // Second pair
    if (two_pairs) begin
      if (second_half) begin
        win_half_d[second_pair]      = 1'b1;
        win_half_d[second_pair+5'd2] = 1'b1;
        win_hold_d[second_pair+5'd1] = 1'b0;
        win_hold_d[second_pair+5'd2] = 1'b0;
      end else begin
        win_full_d[second_pair]      = 1'b1;
        win_full_d[second_pair+5'd1] = 1'b1;
        win_hold_d[second_pair+5'd1] = 1'b0;
      end
    end

    // Launch-off-shift window: single pulses one and two cycles after the
    // launch edge, held only after the last one. HALF_FULL never reaches
    // here in a LOS session, and would run as FULL_HALF.
    los_full = (order_i != CAPTURE_HALF);
    los_half = (order_i != CAPTURE_FULL);
    if (launch_i == LAUNCH_LOS) begin
      win_full_d = WIN_MAX'(los_full);
      win_half_d = WIN_MAX'({los_half, 1'b0});
      win_hold_d = {{(WIN_MAX - 2) {1'b1}}, !los_half, 1'b0};
      win_last_d = PHASE_W'(los_half) + PHASE_W'(dead_after_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_full_q <= '0;
      win_half_q <= '0;
      win_hold_q <= '1;
      win_last_q <= 5'd1;
    end else begin
      win_full_q <= win_full_d;
      win_half_q <= win_half_d;
      win_hold_q <= win_hold_d;
      win_last_q <= win_last_d;
    end
  end

  // ===========================================================================
  // Launch period program
  // ===========================================================================

  // The launch period runs d + dead_before cycles. The extra length is kept
  // minus one, so that its last phase is a single add to the divider.
  logic               los_q;
  logic [PHASE_W-1:0] launch_extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      los_q          <= 1'b0;
      launch_extra_q <= '1;
    end else begin
      los_q          <= (launch_i == LAUNCH_LOS);
      launch_extra_q <= PHASE_W'(dead_before_i) - 1'b1;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  typedef enum logic [2:0] {
    OCC_IDLE        = 3'd0,
    OCC_SHIFT       = 3'd1,
    OCC_CAPT        = 3'd2,
    OCC_HOLD        = 3'd3,
    OCC_LAUNCH      = 3'd4,
    OCC_LAUNCH_HOLD = 3'd5
  } occ_mode_e;

  occ_mode_e               mode_q;
  occ_mode_e               mode_d;
  logic      [PHASE_W-1:0] phase_q;
  logic      [PHASE_W-1:0] phase_d;
  logic      [  DIV_W-1:0] div_q;
  logic      [  DIV_W-1:0] div_d;
  logic      [PHASE_W-1:0] last_phase_q;
  logic      [PHASE_W-1:0] last_phase_d;
  rate_t                   rate_q;
  rate_t                   rate_d;
  logic                    scan_q;
  logic                    scan_d;
  logic                    rate_point;
  logic                    boundary;
  logic                    take;
  logic                    restart;
  logic                    launch_end;
  logic      [  DIV_W-1:0] new_div;
  logic      [PHASE_W-1:0] launch_last;
  logic      [PHASE_W-1:0] next_step;
  logic                    at_last_d;

  // The end-of-period and end-of-window compares are registered from the
  // next phase, so the take and the enables behind it start from flops.
  logic                    at_last_q;
  logic                    at_win_last_q;

  // Out-of-range dividers run at the slowest rate
  assign new_div = ((rate_i.div < DIV_W'(DIV_MIN)) || (rate_i.div > DIV_W'(DIV_MAX)))
                 ? DIV_W'(DIV_MAX) : rate_i.div;

  assign launch_last = PHASE_W'(new_div) + launch_extra_q;
  assign next_step = phase_q + 1'b1;
  assign launch_end = (mode_q == OCC_LAUNCH) && at_last_q;

  always_comb begin
    mode_d       = mode_q;
    phase_d      = phase_q;
    div_d        = div_q;
    last_phase_d = last_phase_q;
    rate_d       = rate_q;
    rate_point   = 1'b0;
    boundary     = 1'b0;
    take         = 1'b0;
    restart      = 1'b0;

    unique case (mode_q)
      OCC_SHIFT: begin
        if (at_last_q) begin
          boundary = 1'b1;
        end else begin
          phase_d = next_step;
        end
      end

      // The window follows the launch edge whatever the rate, so the launch
      // cycle is no rate point and the capture is taken without a request.
      // Every earlier cycle is one, and a pause or a new divider there
      // starts the period again.
      OCC_LAUNCH: begin
        if (at_last_q) begin
          take    = enable_i;
          mode_d  = OCC_CAPT;
          phase_d = '0;
        end else begin
          rate_point = 1'b1;
          if (rate_i.pause) begin
            mode_d  = OCC_LAUNCH_HOLD;
            phase_d = '0;
          end else if (new_div != div_q) begin
            restart = 1'b1;
          end else begin
            phase_d = next_step;
          end
        end
      end

      OCC_LAUNCH_HOLD: begin
        rate_point = 1'b1;
        if (!rate_i.pause) begin
          restart = 1'b1;
        end
      end

      OCC_CAPT: begin
        if (at_win_last_q) begin
          boundary = 1'b1;
        end else begin
          phase_d = next_step;
          if (win_hold_q[next_step]) begin
            rate_point = 1'b1;
            if (rate_i.pause) begin
              mode_d = OCC_HOLD;
            end
          end
        end
      end

      OCC_HOLD: begin
        rate_point = 1'b1;
        if (!rate_i.pause) begin
          mode_d = OCC_CAPT;
        end
      end

      default: begin
        boundary = 1'b1;
      end
    endcase

    if (restart) begin
      mode_d       = OCC_LAUNCH;
      phase_d      = '0;
      div_d        = new_div;
      last_phase_d = launch_last;
    end

    if (boundary) begin
      rate_point = 1'b1;
      mode_d     = OCC_IDLE;
      phase_d    = '0;
      if (enable_i && op_valid_i && !rate_i.pause) begin
        take = 1'b1;
        if (op_capture_i) begin
          mode_d = OCC_CAPT;
        end else if (op_launch_i && los_q) begin
          mode_d       = OCC_LAUNCH;
          div_d        = new_div;
          last_phase_d = launch_last;
        end else begin
          mode_d       = OCC_SHIFT;
          div_d        = new_div;
          last_phase_d = PHASE_W'(new_div) - 1'b1;
        end
      end
    end

    if (rate_point) begin
      rate_d = rate_i;
    end

    // Session stopped: every enable falls at the next edge
    if (!enable_i) begin
      mode_d  = OCC_IDLE;
      phase_d = '0;
    end
  end

  assign at_last_d = (phase_d == last_phase_d);

  always_comb begin
    unique case (mode_d)
      OCC_SHIFT:       scan_d = 1'b1;
      OCC_LAUNCH:      scan_d = 1'b1;
      OCC_LAUNCH_HOLD: scan_d = 1'b1;
      OCC_CAPT:        scan_d = 1'b0;
      OCC_HOLD:        scan_d = 1'b0;
      default:         scan_d = scan_q;
    endcase
    if (!enable_i) begin
      scan_d = 1'b0;
    end
  end

  // ===========================================================================
  // Registers and outputs
  // ===========================================================================

  logic [NUM_GROUPS-1:0] shift_d;
  logic [NUM_GROUPS-1:0] shift_q;
  logic                  full_q;
  logic                  half_q;
  logic [   DIV_SEL-1:0] div_index;

  // Every group shifts together at the launch edge
  assign div_index = DIV_SEL'(div_d - DIV_W'(DIV_MIN));

  always_comb begin
    unique case (mode_d)
      OCC_SHIFT:  shift_d = FIRE[div_index][phase_d[3:0]];
      OCC_LAUNCH: shift_d = {NUM_GROUPS{at_last_d}};
      default:    shift_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q        <= OCC_IDLE;
      phase_q       <= '0;
      div_q         <= DIV_W'(DIV_MAX);
      last_phase_q  <= PHASE_W'(DIV_MAX - 1);
      rate_q        <= '{pause: 1'b1, div: DIV_W'(DIV_MAX)};
      scan_q        <= 1'b0;
      shift_q       <= '0;
      full_q        <= 1'b0;
      half_q        <= 1'b0;
      at_last_q     <= 1'b0;
      at_win_last_q <= 1'b0;
    end else begin
      mode_q        <= mode_d;
      phase_q       <= phase_d;
      div_q         <= div_d;
      last_phase_q  <= last_phase_d;
      rate_q        <= rate_d;
      scan_q        <= scan_d;
      shift_q       <= shift_d;
      full_q        <= (mode_d == OCC_CAPT) && win_full_q[phase_d];
      half_q        <= (mode_d == OCC_CAPT) && win_half_q[phase_d];
      at_last_q     <= at_last_d;
      at_win_last_q <= (phase_d == win_last_d);
    end
  end

  assign rate_o         = rate_q;
  assign apply_o        = rate_point;
  assign take_o         = take;
  assign period_end_o   = ((mode_q == OCC_SHIFT) || (mode_q == OCC_LAUNCH)) && at_last_q;
  assign busy_o         = (mode_q != OCC_IDLE);

  assign scan_en_o      = scan_q;
  assign shift_en_o     = shift_q;
  assign capture_full_o = full_q;
  assign capture_half_o = half_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Single-expression forms, also taken by the formal flow
  `LHS_ASSERT_I(a_shift_needs_scan, !(|shift_q) || scan_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_capture_no_scan, !(full_q || half_q) || !scan_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_one_domain, !(full_q && half_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_hold_paused_i,
                ((mode_q != OCC_HOLD) && (mode_q != OCC_LAUNCH_HOLD)) || rate_q.pause, clk_i,
                rst_ni)
  `LHS_ASSERT(a_full_pair, !los_q && full_q && enable_i && !$past(full_q) |=> full_q, clk_i, rst_ni)
  `LHS_ASSERT(a_half_pair, !los_q && half_q && enable_i && !$past(half_q, 2)
                           ##1 enable_i |=> half_q, clk_i, rst_ni)
  `LHS_ASSERT(a_div_stable, mode_q == OCC_SHIFT && phase_q != last_phase_q |=> $stable(div_q),
              clk_i, rst_ni)
  `LHS_ASSERT_I(a_div_range, (div_q >= DIV_W'(DIV_MIN)) && (div_q <= DIV_W'(DIV_MAX)), clk_i,
                rst_ni)
  `LHS_ASSERT(a_take_at_boundary, take |-> (boundary && !rate_i.pause) || launch_end, clk_i, rst_ni)
  `LHS_ASSERT_I(a_at_last, at_last_q == (phase_q == last_phase_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_at_win_last, at_win_last_q == (phase_q == win_last_q), clk_i, rst_ni)

  // Edges since the last reset. A reset that falls in the time step of an
  // edge is missed by the sampled reset of a look-back assertion, but it
  // clears this count, so the pair checks wait until no pair can span it.
  logic [2:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != '1) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // Capture pairs complete whatever the rate, unless the session stops
  `LHS_ASSERT_I(a_full_pair_i, los_q || full_q || (settled_q != '1) || !($past(full_q && enable_i)
                && !$past(full_q, 2)), clk_i, rst_ni)
  `LHS_ASSERT_I(a_half_pair_i, los_q || (settled_q != '1) || !($past(half_q && enable_i, 2)
                && !$past(half_q, 4) && $past(enable_i && rst_ni)) || half_q, clk_i, rst_ni)

  // ===========================================================================
  // Launch-off-shift assertions
  // ===========================================================================

  // Launch edge of a LOS session, and one that the window follows
  logic launch_edge;
  logic launch_go;

  assign launch_edge = los_q && (&shift_q);
  assign launch_go   = launch_edge && enable_i;

  // All 16 shift enables together only at the launch edge, which is the last
  // cycle of a launch period, and no group shifts earlier in the period
  `LHS_ASSERT_I(a_launch_all_groups_i, !(&shift_q) || (los_q && launch_end), clk_i, rst_ni)
  `LHS_ASSERT_I(a_launch_period_quiet_i,
                (mode_q != OCC_LAUNCH) || (shift_q == {NUM_GROUPS{at_last_q}}), clk_i, rst_ni)
  `LHS_ASSERT_I(a_launch_hold_quiet_i,
                (mode_q != OCC_LAUNCH_HOLD) || (scan_q && !(|shift_q) && !full_q && !half_q),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_launch_length_i,
                (mode_q != OCC_LAUNCH) || (last_phase_q == PHASE_W'(div_q) + launch_extra_q),
                clk_i, rst_ni)

  // Capture enables of a LOS session: full one cycle after a launch edge,
  // half two cycles after it, at no other time. The registered launch kind
  // stands in every antecedent that looks back, because a reset clears it
  // even when the reset falls in the time step of an edge and the sampled
  // reset misses it.
  `LHS_ASSERT_I(a_los_full_after_i, !(los_q && full_q) || $past(launch_edge), clk_i, rst_ni)
  `LHS_ASSERT_I(a_los_half_after_i, !(los_q && half_q) || $past(launch_edge, 2), clk_i, rst_ni)
  `LHS_ASSERT_I(a_los_full_follows_i, !(los_q && $past(launch_go)) || (full_q == win_full_q[0]),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_los_half_follows_i, !(los_q && $past(launch_go, 2) && $past(enable_i)
                && win_half_q[1]) || half_q, clk_i, rst_ni)

  // Scan enable falls at the launch edge, so the window starts with it low
  `LHS_ASSERT_I(a_los_scan_low_i, !(los_q && $past(launch_go)) || !scan_q, clk_i, rst_ni)

  // No rate point at the launch edge nor before the last capture pulse, and
  // no pause, stall or rate change from the launch edge to that pulse
  `LHS_ASSERT_I(a_launch_edge_no_rate_i, !launch_end || !rate_point, clk_i, rst_ni)
  `LHS_ASSERT_I(a_los_first_no_rate_i, !(los_q && $past(launch_go)
                && win_half_q[1]) || !rate_point, clk_i, rst_ni)
  `LHS_ASSERT_I(a_los_first_runs_i, !(los_q && $past(launch_go)
                ) || ((mode_q == OCC_CAPT) && (rate_q == $past(rate_q))), clk_i, rst_ni)
  `LHS_ASSERT_I(a_los_second_runs_i, !(los_q && $past(launch_go, 2) && $past(enable_i)
                && win_half_q[1]) || ((mode_q == OCC_CAPT) && (rate_q == $past(rate_q))), clk_i,
                rst_ni)

endmodule

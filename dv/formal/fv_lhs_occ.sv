// =============================================================================
// fv_lhs_occ.sv
// Formal harness for the clock enable sequencer
// =============================================================================

module fv_lhs_occ
  import lhs_pkg::*;
(
  input  logic           clk,
  input  logic           rst_ni,
  input  logic [2:0]     dead_before,
  input  logic [2:0]     dead_after,
  input  capture_order_e order,
  input  launch_e        launch,
  input  logic           enable,
  input  rate_t          rate,
  input  logic           op_valid,
  input  logic           op_capture,
  input  logic           op_launch
);

  rate_t                 rate_in_force;
  logic                  apply;
  logic                  take;
  logic                  period_end;
  logic                  busy;
  logic                  scan_en;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                  capture_full;
  logic                  capture_half;

  lhs_occ u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .dead_before_i  (dead_before),
    .dead_after_i   (dead_after),
    .order_i        (order),
    .launch_i       (launch),
    .enable_i       (enable),
    .rate_i         (rate),
    .rate_o         (rate_in_force),
    .apply_o        (apply),
    .op_valid_i     (op_valid),
    .op_capture_i   (op_capture),
    .op_launch_i    (op_launch),
    .take_o         (take),
    .period_end_o   (period_end),
    .busy_o         (busy),
    .scan_en_o      (scan_en),
    .shift_en_o     (shift_en),
    .capture_full_o (capture_full),
    .capture_half_o (capture_half)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic       first_q   = 1'b1;
  logic       rst_q     = 1'b0;
  logic [8:0] program_q = '0;

  always @(posedge clk) begin
    first_q   <= 1'b0;
    rst_q     <= rst_ni;
    program_q <= {dead_before, dead_after, order, launch};

    // Reset in the first cycle. The capture program and launch kind are
    // stable while the engine runs, and no operation is offered in the first
    // cycle after reset, while the window table loads.
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (program_q == {dead_before, dead_after, order, launch});
      assume (rst_q || !op_valid);
    end
  end

  // ===========================================================================
  // Engine protocol of the launch period
  // ===========================================================================

  logic los;
  logic has_full;
  logic has_half;
  logic launch_edge;
  logic launch_take;

  assign los         = (launch == LAUNCH_LOS);
  assign has_full    = (order == CAPTURE_FULL) || (order == CAPTURE_FULL_HALF);
  assign has_half    = (order == CAPTURE_HALF) || (order == CAPTURE_FULL_HALF);
  assign launch_edge = &shift_en;
  assign launch_take = take && op_valid && op_launch && !op_capture;

  // Set from the take of a launch period to its launch edge
  logic launch_run_q = 1'b0;
  // Set from the take of a launch period to the take of its capture
  logic capture_due_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_ni || !enable) begin
      launch_run_q  <= 1'b0;
      capture_due_q <= 1'b0;
    end else begin
      if (launch_take) begin
        launch_run_q <= 1'b1;
      end else if (launch_edge) begin
        launch_run_q <= 1'b0;
      end

      if (launch_take) begin
        capture_due_q <= 1'b1;
      end else if (take && op_capture) begin
        capture_due_q <= 1'b0;
      end
    end
  end

  // The engine marks only the last shift period of a LOS load as a launch
  // period, and in a LOS session offers a capture only after it, from the
  // cycle after its take until the capture is taken. A LOS session never
  // has ORDER HALF_FULL, which the engine refuses at START.
  always @(posedge clk) begin
    if (!first_q) begin
      assume (!op_launch || (los && !op_capture));
      assume (!(los && (order == CAPTURE_HALF_FULL)));
      assume (!(los && op_valid && op_capture) || capture_due_q);
      assume (!capture_due_q || !enable || (op_valid && op_capture));
    end
  end

`ifdef OCC_PORTS

  // An abort clears the engine's operation in the edge that drops enable, and
  // every rate that the engine requests has a divider of 4 to 16
  always @(posedge clk) begin
    if (!first_q) begin
      assume (enable || !op_valid);
      assume ((rate.div >= DIV_W'(DIV_MIN)) && (rate.div <= DIV_W'(DIV_MAX)));
    end
  end

  // ===========================================================================
  // Launch and capture rules at the ports
  // ===========================================================================

  // A launch edge one and two cycles back, and the same edge in a session
  // that is still live. An abort may drop enable at any cycle, which ends
  // the session and its window.
  logic  edge_q1 = 1'b0;
  logic  edge_q2 = 1'b0;
  logic  live_q1 = 1'b0;
  logic  live_q2 = 1'b0;
  rate_t rate_q1 = '0;
  rate_t rate_q2 = '0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      edge_q1 <= 1'b0;
      edge_q2 <= 1'b0;
      live_q1 <= 1'b0;
      live_q2 <= 1'b0;
    end else begin
      edge_q1 <= launch_edge;
      edge_q2 <= edge_q1;
      live_q1 <= launch_edge && enable;
      live_q2 <= live_q1 && enable;
    end
    rate_q1 <= rate_in_force;
    rate_q2 <= rate_q1;
  end

  always @(posedge clk) begin
    if (rst_ni) begin
      // All 16 shift enables only at a launch edge of a LOS session, with
      // scan enable high there and low in the next cycle, and no shift
      // enable in the launch period before its edge
      p_all_shift_los: assert (!launch_edge || (los && scan_en));
      p_edge_scan_low: assert (!edge_q1 || !scan_en);
      p_launch_quiet: assert (!launch_run_q || launch_edge || (shift_en == '0));

      // Captures of a LOS session one cycle (full) or two (half) after a
      // launch edge and at no other time, and always there while the
      // session is live
      p_los_full_after_edge: assert (!(los && capture_full) || edge_q1);
      p_los_half_after_edge: assert (!(los && capture_half) || edge_q2);
      p_los_full_follows: assert (!(live_q1 && enable && has_full) || capture_full);
      p_los_half_follows: assert (!(live_q2 && enable && has_half) || capture_half);

      // Scan enable low with every capture pulse
      p_capture_scan_low: assert (!(capture_full || capture_half) || !scan_en);

      // No rate point, rate change or stop from a launch edge to the last
      // capture pulse, whose own cycle is a rate point
      p_edge_no_rate: assert (!(los && launch_edge) || !apply);
      p_edge_hold: assert (!(live_q1 && enable) || (busy && (rate_in_force == rate_q1)));
      p_half_no_rate: assert (!(live_q1 && enable && has_half) || !apply);
      p_half_hold: assert (!(live_q2 && enable && has_half)
                           || (busy && (rate_in_force == rate_q2)));
    end
  end

`endif

`ifdef OCC_COVER

  // ===========================================================================
  // Cases the port proof reaches
  // ===========================================================================

  logic launch_hold_q = 1'b0;
  logic restart_q     = 1'b0;

  // A pause or a new divider taken in a launch period before its edge
  always @(posedge clk) begin
    if (!rst_ni) begin
      launch_hold_q <= 1'b0;
      restart_q     <= 1'b0;
    end else begin
      if (launch_edge) begin
        launch_hold_q <= 1'b0;
        restart_q     <= 1'b0;
      end else if (launch_run_q && apply && (rate != rate_in_force)) begin
        launch_hold_q <= rate.pause;
        restart_q     <= !rate.pause;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_ni) begin
      c_los_edge: cover (los && launch_edge && (dead_before != '0));
      c_los_full: cover (los && capture_full && (order == CAPTURE_FULL_HALF));
      c_los_half: cover (los && capture_half);
      c_loc_half: cover (!los && capture_half && (order == CAPTURE_HALF_FULL));
      c_restart_edge: cover (restart_q && launch_edge);
      c_hold_edge: cover (launch_hold_q && launch_edge);
      c_window_pause: cover (los && busy && !scan_en && rate_in_force.pause);
    end
  end

`endif

endmodule

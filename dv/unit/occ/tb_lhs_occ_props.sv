// =============================================================================
// tb_lhs_occ_props.sv
// Launch and capture rules at the clock controller ports
// =============================================================================

module tb_lhs_occ_props
  import lhs_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input capture_order_e        order_i,
  input launch_e               launch_i,
  input logic                  enable_i,
  input logic                  op_valid_i,
  input logic                  op_capture_i,
  input logic                  op_launch_i,
  input logic                  take_o,
  input rate_t                 rate_o,
  input logic                  apply_o,
  input logic                  busy_o,
  input logic                  scan_en_o,
  input logic [NUM_GROUPS-1:0] shift_en_o,
  input logic                  capture_full_o,
  input logic                  capture_half_o
);

  int unsigned failures = 0;

  logic los;
  logic edge_now;
  logic has_full;
  logic has_half;
  logic launch_run_q;

  assign los      = (launch_i == LAUNCH_LOS);
  assign edge_now = &shift_en_o;
  assign has_full = (order_i == CAPTURE_FULL) || (order_i == CAPTURE_FULL_HALF);
  assign has_half = (order_i == CAPTURE_HALF) || (order_i == CAPTURE_FULL_HALF);

  // From the take of a launch period to its launch edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_run_q <= 1'b0;
    end else if (!enable_i) begin
      launch_run_q <= 1'b0;
    end else if (take_o && op_valid_i && op_launch_i && !op_capture_i) begin
      launch_run_q <= 1'b1;
    end else if (edge_now) begin
      launch_run_q <= 1'b0;
    end
  end

  `define OCC_PROP(name, prop)                                                \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop))     \
    else begin                                                                \
      failures++;                                                             \
      if (failures <= 40) $display("ERROR %0t assertion %m failed", $realtime); \
    end

  // All 16 shift enables only at a launch edge of a LOS session, with scan
  // enable high there and low in the window after it, and no shift enable in
  // the launch period before its edge
  `OCC_PROP(a_all_shift_los, edge_now |-> los && scan_en_o ##1 !scan_en_o)
  `OCC_PROP(a_launch_quiet, launch_run_q && !edge_now |-> shift_en_o == '0)

  // Captures of a LOS session only one (full) or two (half) cycles after a
  // launch edge, and always there while the session is live
  `OCC_PROP(a_los_full_after_edge, los && capture_full_o |-> $past(edge_now))
  `OCC_PROP(a_los_half_after_edge, los && capture_half_o |-> $past(edge_now, 2))
  `OCC_PROP(a_los_full_follows,
            los && edge_now && enable_i && has_full ##1 enable_i |-> capture_full_o)
  `OCC_PROP(a_los_half_follows,
            los && edge_now && enable_i && has_half ##1 enable_i ##1 enable_i |-> capture_half_o)

  // Scan enable low with every capture pulse
  `OCC_PROP(a_capture_scan_low, capture_full_o || capture_half_o |-> !scan_en_o)

  // No rate point, rate change or stop from a launch edge to the last capture
  // pulse. The last pulse's own cycle is a rate point.
  `OCC_PROP(a_los_edge_no_rate, los && edge_now |-> !apply_o)
  `OCC_PROP(a_los_edge_hold,
            los && edge_now && enable_i ##1 enable_i |-> busy_o && $stable(rate_o))
  `OCC_PROP(a_los_half_no_rate,
            los && edge_now && enable_i && has_half ##1 enable_i |-> !apply_o)
  `OCC_PROP(a_los_half_hold,
            los && edge_now && enable_i && has_half ##1 enable_i ##1 enable_i
            |-> busy_o && $stable(rate_o))

  `undef OCC_PROP

  c_los_edge: cover property (@(posedge clk_i) disable iff (!rst_ni) los && edge_now);
  c_los_full: cover property (@(posedge clk_i) disable iff (!rst_ni) los && capture_full_o);
  c_los_half: cover property (@(posedge clk_i) disable iff (!rst_ni) los && capture_half_o);

endmodule

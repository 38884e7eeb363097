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
  input  logic           enable,
  input  rate_t          rate,
  input  logic           op_valid,
  input  logic           op_capture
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
    .enable_i       (enable),
    .rate_i         (rate),
    .rate_o         (rate_in_force),
    .apply_o        (apply),
    .op_valid_i     (op_valid),
    .op_capture_i   (op_capture),
    .take_o         (take),
    .period_end_o   (period_end),
    .busy_o         (busy),
    .scan_en_o      (scan_en),
    .shift_en_o     (shift_en),
    .capture_full_o (capture_full),
    .capture_half_o (capture_half)
  );

  // The properties are the assertions of lhs_occ
  logic       first_q   = 1'b1;
  logic       rst_q     = 1'b0;
  logic [7:0] program_q = '0;

  always @(posedge clk) begin
    first_q   <= 1'b0;
    rst_q     <= rst_ni;
    program_q <= {dead_before, dead_after, order};

    // Reset in the first cycle. The capture program is stable while the
    // engine runs, and no operation is offered in the first cycle after
    // reset, while the window table loads.
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (program_q == {dead_before, dead_after, order});
      assume (rst_q || !op_valid);
    end
  end

endmodule

// =============================================================================
// fv_lhs_iso.sv
// Formal harness for the partition sequencer
// =============================================================================

module fv_lhs_iso
  import lhs_pkg::*;
(
  input  logic clk,
  input  logic por_ni,
  input  logic eng_rst_ni,
  input  logic run_req,
  input  logic abort_req,
  input  logic release_req,
  input  logic quiesce_ack,
  input  logic scan_en,
  input  logic [NUM_GROUPS-1:0] shift_en,
  input  logic capture_full,
  input  logic capture_half
);

  logic                  quiesce_req;
  logic                  clamp;
  logic                  part_reset;
  logic                  scan_en_out;
  logic [NUM_GROUPS-1:0] shift_en_out;
  logic                  capture_full_out;
  logic                  capture_half_out;
  iso_state_e            state;
  logic                  held;
  logic                  timeout;
  logic                  engine_reset;
  logic                  live;
  logic                  ack_seen;

  lhs_iso u_dut (
    .clk_i          (clk),
    .por_ni         (por_ni),
    .eng_rst_ni     (eng_rst_ni),
    .run_req_i      (run_req),
    .abort_req_i    (abort_req),
    .release_req_i  (release_req),
    .quiesce_req_o  (quiesce_req),
    .quiesce_ack_i  (quiesce_ack),
    .clamp_o        (clamp),
    .part_reset_o   (part_reset),
    .scan_en_i      (scan_en),
    .shift_en_i     (shift_en),
    .capture_full_i (capture_full),
    .capture_half_i (capture_half),
    .scan_en_o      (scan_en_out),
    .shift_en_o     (shift_en_out),
    .capture_full_o (capture_full_out),
    .capture_half_o (capture_half_out),
    .state_o        (state),
    .held_o         (held),
    .timeout_o      (timeout),
    .engine_reset_o (engine_reset),
    .live_o         (live),
    .ack_seen_o     (ack_seen)
  );

  // Power-on reset in the first cycle, every other input free. The
  // properties are the assertions of lhs_iso.
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    if (first_q) begin
      assume (!por_ni);
    end
  end

endmodule

// =============================================================================
// lhs_eng_dbg.sv
// Engine debug segment read from the TAP
// =============================================================================

`include "lhs_assert.svh"

module lhs_eng_dbg
  import lhs_pkg::*;
#(
  parameter int unsigned WIDTH = 224
) (
  // Engine domain
  input logic             clk_i,
  input logic             rst_ni,
  input logic [WIDTH-1:0] snapshot_i,

  // Test clock domain
  input  logic         tck_i,
  input  logic         trst_ni,
  input  lhs_dbg_req_t dbg_req_i,
  output logic         dbg_tdo_o
);

  // ===========================================================================
  // Snapshot crossing
  // ===========================================================================

  // The engine offers a new snapshot as soon as the previous one has been
  // taken, so the copy in the test clock domain is at most one handshake old.
  logic             snap_valid;
  logic [WIDTH-1:0] snap_data;
  logic             src_ready;
  logic             src_done;
  logic             src_resp;

  // TCK is about twelve times slower than the engine clock. The request stays
  // low for 32 engine cycles after each transfer and for 64 after a reset, so
  // the test clock side always sees it fall before the next one rises.
  lhs_hs_sync #(
    .WIDTH        (WIDTH),
    .RESP_WIDTH   (1),
    .SETTLE_CYCLES(64),
    .GAP_CYCLES   (32)
  ) u_snapshot (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(1'b1),
    .src_data_i (snapshot_i),
    .src_ready_o(src_ready),
    .src_done_o (src_done),
    .src_resp_o (src_resp),
    .dst_clk_i  (tck_i),
    .dst_rst_ni (trst_ni),
    .dst_valid_o(snap_valid),
    .dst_data_o (snap_data),
    .dst_ready_i(1'b1),
    .dst_resp_i (1'b0)
  );

  // ===========================================================================
  // Shift register
  // ===========================================================================

  logic [WIDTH-1:0] held_q;
  logic [WIDTH-1:0] shift_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      held_q  <= '0;
      shift_q <= '0;
    end else begin
      if (snap_valid) begin
        held_q <= snap_data;
      end
      if (dbg_req_i.select && dbg_req_i.capture) begin
        shift_q <= held_q;
      end else if (dbg_req_i.select && dbg_req_i.shift) begin
        shift_q <= {dbg_req_i.tdi, shift_q[WIDTH-1:1]};
      end
    end
  end

  assign dbg_tdo_o = shift_q[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_one_action, !(dbg_req_i.select && dbg_req_i.capture && dbg_req_i.shift), tck_i,
              trst_ni)

  // Unused handshake outputs
  logic unused;
  assign unused = src_ready ^ src_done ^ src_resp ^ dbg_req_i.update;

endmodule

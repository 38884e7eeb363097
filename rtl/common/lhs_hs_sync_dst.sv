// =============================================================================
// lhs_hs_sync_dst.sv
// Destination half of the four-phase handshake crossing
// =============================================================================

`include "lhs_assert.svh"

module lhs_hs_sync_dst #(
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned RESP_WIDTH = 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                  req_i,
  input  logic [     WIDTH-1:0] data_i,
  output logic                  ack_o,
  output logic [RESP_WIDTH-1:0] resp_o,

  output logic                  valid_o,
  output logic [     WIDTH-1:0] data_o,
  input  logic                  ready_i,
  input  logic [RESP_WIDTH-1:0] resp_i
);

  // ===========================================================================
  // Request synchronizer
  // ===========================================================================

  logic req_sync;

  lhs_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b0)
  ) u_req_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (req_i),
    .q_o   (req_sync)
  );

  // ===========================================================================
  // Capture, offer and acknowledge
  // ===========================================================================

  // The source holds data_i from before it raises the request until it sees
  // the acknowledge, so it is stable when the synchronized request is seen.
  // A reset here drops the acknowledge. A request still held high when the
  // reset ends is then captured and offered as a new one, because the logic
  // behind this port has lost it, and the source must keep such a request up
  // until it sees the acknowledge rise again.
  logic                  ack_q;
  logic                  pending_q;
  logic                  withdrawn_q;
  logic [     WIDTH-1:0] data_q;
  logic [RESP_WIDTH-1:0] resp_q;
  logic                  capture;
  logic                  answer;

  assign capture = req_sync && !ack_q && !pending_q;
  assign answer  = pending_q && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (capture) begin
      pending_q <= 1'b1;
    end else if (answer) begin
      pending_q <= 1'b0;
    end
  end

  // A request that falls before it is answered was cut short by a reset of
  // the source. It is still offered here, but answering it raises no
  // acknowledge, which the source would take for its next request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrawn_q <= 1'b0;
    end else if (capture) begin
      withdrawn_q <= 1'b0;
    end else if (pending_q && !req_sync) begin
      withdrawn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
    end else if (answer && !withdrawn_q && req_sync) begin
      ack_q <= 1'b1;
    end else if (!req_sync) begin
      ack_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      data_q <= data_i;
    end
  end

  // The response is held while the acknowledge is high
  always_ff @(posedge clk_i) begin
    if (answer) begin
      resp_q <= resp_i;
    end
  end

  assign valid_o = pending_q;
  assign data_o  = data_q;
  assign ack_o   = ack_q;
  assign resp_o  = resp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_STABLE(offer_held, valid_o, ready_i, data_o, clk_i, rst_ni)
  `LHS_ASSERT(ack_held_while_req, ack_q && req_sync |=> ack_q, clk_i, rst_ni)
  `LHS_ASSERT(resp_held, ack_q |=> !ack_q || $stable(resp_q), clk_i, rst_ni)
  `LHS_ASSERT(no_offer_while_ack, !(ack_q && pending_q), clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(data_known, data_i, capture, clk_i, rst_ni)

endmodule

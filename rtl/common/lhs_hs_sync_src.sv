// =============================================================================
// lhs_hs_sync_src.sv
// Source half of the four-phase handshake crossing
// =============================================================================

`include "lhs_assert.svh"

module lhs_hs_sync_src #(
  parameter int unsigned WIDTH         = 8,
  parameter int unsigned RESP_WIDTH    = 1,
  parameter int unsigned SETTLE_CYCLES = 16,
  parameter int unsigned GAP_CYCLES    = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                  valid_i,
  input  logic [     WIDTH-1:0] data_i,
  output logic                  ready_o,
  output logic                  done_o,
  output logic [RESP_WIDTH-1:0] resp_o,

  output logic                  req_o,
  output logic [     WIDTH-1:0] data_o,
  input  logic                  ack_i,
  input  logic [RESP_WIDTH-1:0] resp_i
);

  // ===========================================================================
  // Acknowledge synchronizer
  // ===========================================================================

  // Resets to 1 so that after a reset of this domain alone no new request is
  // raised until the destination has been seen to drop a stale acknowledge.
  logic ack_sync;

  lhs_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b1)
  ) u_ack_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (ack_i),
    .q_o   (ack_sync)
  );

  // ===========================================================================
  // Request and held data
  // ===========================================================================

  // After a reset the request stays low for SETTLE_CYCLES, so that the
  // destination sees a request cut short by the reset as withdrawn before a
  // new one is raised. This covers a destination clock up to four times
  // slower than this one.
  //
  // After every transfer the request stays low for at least GAP_CYCLES. A
  // reset of the destination drops the acknowledge, so the next request could
  // otherwise rise before the destination has seen this one fall, and the
  // two would merge. Eight cycles cover a destination clock up to three
  // times slower than this one.
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic                  req_q;
  logic                  done_q;
  logic [  SETTLE_W-1:0] settle_q;
  logic                  settled;
  logic [     WIDTH-1:0] data_q;
  logic [RESP_WIDTH-1:0] resp_q;
  logic                  accept;
  logic                  finish;

  assign settled = (settle_q == SETTLE_W'(SETTLE_CYCLES));
  assign ready_o = settled && !req_q && !ack_sync;
  assign accept  = valid_i && ready_o;
  assign finish  = req_q && ack_sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (finish) begin
      settle_q <= SETTLE_W'(SETTLE_CYCLES - GAP_CYCLES);
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
      if (accept) begin
        req_q <= 1'b1;
      end else if (finish) begin
        req_q <= 1'b0;
      end
    end
  end

  // Held data has no reset so that a reset here never changes it while the
  // destination may be capturing it.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      data_q <= data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      resp_q <= resp_i;
    end
  end

  assign req_o  = req_q;
  assign data_o = data_q;
  assign done_o = done_q;
  assign resp_o = resp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(req_held_until_ack, req_q && !ack_sync |=> req_q, clk_i, rst_ni)
  `LHS_ASSERT(data_held, req_q |=> !req_q || $stable(data_q), clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(data_known, data_i, accept, clk_i, rst_ni)
  `LHS_ASSERT(one_done_per_request, done_q |-> !req_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  initial begin
    if (GAP_CYCLES < 1 || GAP_CYCLES > SETTLE_CYCLES) begin
      $fatal(1, "lhs_hs_sync_src needs 1 <= GAP_CYCLES <= SETTLE_CYCLES");
    end
  end
`endif

endmodule

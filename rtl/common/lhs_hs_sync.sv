// =============================================================================
// lhs_hs_sync.sv
// Four-phase handshake crossing with held data
// =============================================================================

`include "lhs_assert.svh"

module lhs_hs_sync #(
  parameter int unsigned WIDTH         = 8,
  parameter int unsigned RESP_WIDTH    = 1,
  parameter int unsigned SETTLE_CYCLES = 16,
  parameter int unsigned GAP_CYCLES    = 8
) (
  // Source domain
  input  logic                  src_clk_i,
  input  logic                  src_rst_ni,
  input  logic                  src_valid_i,
  input  logic [     WIDTH-1:0] src_data_i,
  output logic                  src_ready_o,
  output logic                  src_done_o,
  output logic [RESP_WIDTH-1:0] src_resp_o,

  // Destination domain
  input  logic                  dst_clk_i,
  input  logic                  dst_rst_ni,
  output logic                  dst_valid_o,
  output logic [     WIDTH-1:0] dst_data_o,
  input  logic                  dst_ready_i,
  input  logic [RESP_WIDTH-1:0] dst_resp_i
);

  logic                  req;
  logic                  ack;
  logic [     WIDTH-1:0] data;
  logic [RESP_WIDTH-1:0] resp;

  lhs_hs_sync_src #(
    .WIDTH        (WIDTH),
    .RESP_WIDTH   (RESP_WIDTH),
    .SETTLE_CYCLES(SETTLE_CYCLES),
    .GAP_CYCLES   (GAP_CYCLES)
  ) u_src (
    .clk_i  (src_clk_i),
    .rst_ni (src_rst_ni),
    .valid_i(src_valid_i),
    .data_i (src_data_i),
    .ready_o(src_ready_o),
    .done_o (src_done_o),
    .resp_o (src_resp_o),
    .req_o  (req),
    .data_o (data),
    .ack_i  (ack),
    .resp_i (resp)
  );

  lhs_hs_sync_dst #(
    .WIDTH     (WIDTH),
    .RESP_WIDTH(RESP_WIDTH)
  ) u_dst (
    .clk_i  (dst_clk_i),
    .rst_ni (dst_rst_ni),
    .req_i  (req),
    .data_i (data),
    .ack_o  (ack),
    .resp_o (resp),
    .valid_o(dst_valid_o),
    .data_o (dst_data_o),
    .ready_i(dst_ready_i),
    .resp_i (dst_resp_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // One completion for every accepted transfer
  `LHS_ASSERT(a_done_before_next, src_valid_i && src_ready_o |=> !src_ready_o until src_done_o,
              src_clk_i, src_rst_ni)
  `LHS_ASSERT(a_done_not_ready, src_done_o |-> !src_ready_o, src_clk_i, src_rst_ni)
  `LHS_ASSERT_KNOWN(a_src_ready_known, src_ready_o, src_clk_i, src_rst_ni)
  `LHS_ASSERT_KNOWN(a_dst_valid_known, dst_valid_o, dst_clk_i, dst_rst_ni)
  `LHS_ASSERT_KNOWN_IF(a_dst_data_known, dst_data_o, dst_valid_o, dst_clk_i, dst_rst_ni)

endmodule

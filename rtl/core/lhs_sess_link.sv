// =============================================================================
// lhs_sess_link.sv
// Central end of one engine link
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_link
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Session tag for control and configuration
  input logic [TAG_W-1:0] tag_i,

  // Pending control messages, held by the row until written
  input  logic             abort_pend_i,
  input  logic      [63:0] abort_payload_i,
  output logic             abort_wr_o,
  input  logic             rate_pend_i,
  input  rate_msg_t        rate_msg_i,
  output logic             rate_wr_o,
  input  logic             start_pend_i,
  input  logic      [63:0] start_payload_i,
  output logic             start_wr_o,
  input  logic             release_pend_i,
  output logic             release_wr_o,
  input  logic             mem_cred_pend_i,
  output logic             mem_cred_wr_o,

  // Configuration words
  input  logic        cfg_valid_i,
  input  logic [63:0] cfg_word_i,
  output logic        cfg_ready_o,

  // Data words from memory
  input  logic     data_valid_i,
  input  lhs_msg_t data_msg_i,
  output logic     data_room_o,

  // Engine messages, taken every cycle
  output logic     up_valid_o,
  output lhs_msg_t up_msg_o,

  output logic link_up_o,

  output link_fwd_t down_fwd_o,
  input  link_bwd_t down_bwd_i,
  input  link_fwd_t up_fwd_i,
  output link_bwd_t up_bwd_o
);

  // ===========================================================================
  // Write selection
  // ===========================================================================

  logic     wr_valid;
  logic     wr_ready;
  lhs_msg_t wr_msg;
  logic     ctrl_any;
  logic     down_up;
  logic     up_up;

  assign ctrl_any = abort_pend_i || rate_pend_i || start_pend_i || release_pend_i
                 || mem_cred_pend_i;

  always_comb begin
    wr_valid      = 1'b0;
    wr_msg        = '0;
    wr_msg.tag    = tag_i;
    abort_wr_o    = 1'b0;
    rate_wr_o     = 1'b0;
    start_wr_o    = 1'b0;
    release_wr_o  = 1'b0;
    mem_cred_wr_o = 1'b0;

    if (abort_pend_i) begin
      wr_valid       = 1'b1;
      wr_msg.kind    = DN_ABORT;
      wr_msg.payload = abort_payload_i;
      abort_wr_o     = wr_ready;
    end else if (rate_pend_i) begin
      wr_valid       = 1'b1;
      wr_msg.kind    = DN_SET_RATE;
      wr_msg.payload = 64'(rate_msg_i);
      rate_wr_o      = wr_ready;
    end else if (start_pend_i) begin
      wr_valid       = 1'b1;
      wr_msg.kind    = DN_START;
      wr_msg.payload = start_payload_i;
      start_wr_o     = wr_ready;
    end else if (release_pend_i) begin
      wr_valid     = 1'b1;
      wr_msg.kind  = DN_RELEASE;
      release_wr_o = wr_ready;
    end else if (mem_cred_pend_i) begin
      wr_valid       = 1'b1;
      wr_msg.kind    = DN_MEM_CRED;
      wr_msg.payload = 64'd1;
      mem_cred_wr_o  = wr_ready;
    end else if (cfg_valid_i) begin
      wr_valid       = 1'b1;
      wr_msg.kind    = DN_CONFIG;
      wr_msg.payload = cfg_word_i;
    end else if (data_valid_i) begin
      wr_valid = 1'b1;
      wr_msg   = data_msg_i;
    end
  end

  assign cfg_ready_o = wr_ready && !ctrl_any;
  assign data_room_o = wr_ready && !ctrl_any;

  // ===========================================================================
  // Link halves
  // ===========================================================================

  lhs_link_fifo_wr u_down (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(wr_valid),
    .wr_data_i (wr_msg),
    .wr_ready_o(wr_ready),
    .link_up_o (down_up),
    .fwd_o     (down_fwd_o),
    .bwd_i     (down_bwd_i)
  );

  lhs_link_fifo_rd u_up (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_valid_o(up_valid_o),
    .rd_data_o (up_msg_o),
    .rd_ready_i(1'b1),
    .link_up_o (up_up),
    .fwd_i     (up_fwd_i),
    .bwd_o     (up_bwd_o)
  );

  assign link_up_o = down_up && up_up;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_one_write, $onehot0({abort_wr_o, rate_wr_o, start_wr_o, release_wr_o, mem_cred_wr_o
                                      }), clk_i, rst_ni)
  `LHS_ASSERT(a_data_not_over_ctrl, (data_valid_i && data_room_o) |-> !ctrl_any, clk_i, rst_ni)
  `LHS_ASSERT(a_cfg_data_apart, !(cfg_valid_i && data_valid_i), clk_i, rst_ni)
  `LHS_ASSERT(
      a_data_tag_kind,
      (data_valid_i && data_room_o) |-> (data_msg_i.kind inside {DN_MASK, DN_SEED, DN_EXPECTED}),
      clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_link_fifo_rd.sv
// Reader half of the asynchronous link FIFO
// =============================================================================

`include "lhs_assert.svh"

module lhs_link_fifo_rd
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  output logic     rd_valid_o,
  output lhs_msg_t rd_data_o,
  input  logic     rd_ready_i,
  output logic     link_up_o,

  input  link_fwd_t fwd_i,
  output link_bwd_t bwd_o
);

  localparam int unsigned INDEX_W = LINK_PTR_W - 1;

  // ===========================================================================
  // Gray code functions
  // ===========================================================================

  function automatic logic [LINK_PTR_W-1:0] gray_to_bin(input logic [LINK_PTR_W-1:0] gray);
    logic [LINK_PTR_W-1:0] bin;
    bin[LINK_PTR_W-1] = gray[LINK_PTR_W-1];
    for (int i = LINK_PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [LINK_PTR_W-1:0] ptr_next(input logic [LINK_PTR_W-1:0] gray);
    logic [LINK_PTR_W-1:0] bin;
    bin = gray_to_bin(gray) + 1'b1;
    return bin ^ (bin >> 1);
  endfunction

  // ===========================================================================
  // Resynchronization
  // ===========================================================================

  logic ptr_clear;

  lhs_link_resync u_resync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .peer_ctrl_i(fwd_i.ctrl),
    .ctrl_o     (bwd_o.ctrl),
    .ptr_clear_o(ptr_clear),
    .link_up_o  (link_up_o)
  );

  // ===========================================================================
  // Write pointer seen in this domain
  // ===========================================================================

  logic [LINK_PTR_W-1:0] wptr_gray_sync;

  lhs_sync #(
    .WIDTH      (LINK_PTR_W),
    .RESET_VALUE('0)
  ) u_wptr_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (fwd_i.wptr_gray),
    .q_o   (wptr_gray_sync)
  );

  // ===========================================================================
  // Read pointer and read port
  // ===========================================================================

  logic [LINK_PTR_W-1:0] rptr_gray_q;
  logic [LINK_PTR_W-1:0] rptr_gray_d;
  logic [LINK_PTR_W-1:0] rptr_bin;
  logic                  pop;

  assign rptr_bin   = gray_to_bin(rptr_gray_q);
  assign rd_valid_o = link_up_o && (rptr_gray_q != wptr_gray_sync);
  assign pop        = rd_valid_o && rd_ready_i;

  // The entry under the read pointer was written at least two clock edges
  // before its write pointer was seen here, so it is read without a register.
  assign rd_data_o  = fwd_i.mem[rptr_bin[INDEX_W-1:0]];

  always_comb begin
    rptr_gray_d = rptr_gray_q;
    if (pop) begin
      rptr_gray_d = ptr_next(rptr_gray_q);
    end
    if (ptr_clear) begin
      rptr_gray_d = '0;
    end
  end

  // Sampled by the peer, so cleared on the clock by the resynchronization
  // only, never by a reset of this domain (see lhs_link_resync)
  always_ff @(posedge clk_i) begin
    rptr_gray_q <= rptr_gray_d;
  end

  // ===========================================================================
  // Crossing outputs
  // ===========================================================================

  assign bwd_o.rptr_gray = rptr_gray_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Cleared by every reset, also by one that begins and ends between two
  // edges, so that no $past check looks back across a reset.
`ifndef SYNTHESIS
  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
`endif

  // Access
  `LHS_ASSERT(read_only_when_up, pop |-> link_up_o, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(data_known, rd_data_o, rd_valid_o, clk_i, rst_ni)
  `LHS_ASSERT(offer_held, rd_valid_o && !rd_ready_i |=> !link_up_o || (rd_valid_o && $stable
                          (rd_data_o)), clk_i, rst_ni)

  // Pointer
  `LHS_ASSERT(ptr_gray_step_in_up, past_valid_q && $past(link_up_o) && link_up_o |-> $countones
                                   (rptr_gray_q ^ $past(rptr_gray_q)) == int'($past(pop)), clk_i,
              rst_ni)
  `LHS_ASSERT(ptr_counts_up_in_up, past_valid_q && $past(link_up_o)
                                   && link_up_o |-> rptr_bin == $past(rptr_bin) + LINK_PTR_W'($past
                                   (pop)), clk_i, rst_ni)
  `LHS_ASSERT(ptr_held_or_cleared, past_valid_q && !$past(link_up_o) |-> rptr_gray_q == $past
                                   (rptr_gray_q) || rptr_gray_q == '0 || $isunknown
                                   ($past(rptr_gray_q)), clk_i, rst_ni)

  `LHS_COVER(backpressure_seen, rd_valid_o && !rd_ready_i, clk_i, rst_ni)

endmodule

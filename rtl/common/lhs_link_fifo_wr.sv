// =============================================================================
// lhs_link_fifo_wr.sv
// Writer half of the asynchronous link FIFO
// =============================================================================

`include "lhs_assert.svh"

module lhs_link_fifo_wr
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic     wr_valid_i,
  input  lhs_msg_t wr_data_i,
  output logic     wr_ready_o,
  output logic     link_up_o,

  output link_fwd_t fwd_o,
  input  link_bwd_t bwd_i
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
    .peer_ctrl_i(bwd_i.ctrl),
    .ctrl_o     (fwd_o.ctrl),
    .ptr_clear_o(ptr_clear),
    .link_up_o  (link_up_o)
  );

  // ===========================================================================
  // Read pointer seen in this domain
  // ===========================================================================

  logic [LINK_PTR_W-1:0] rptr_gray_sync;

  lhs_sync #(
    .WIDTH      (LINK_PTR_W),
    .RESET_VALUE('0)
  ) u_rptr_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (bwd_i.rptr_gray),
    .q_o   (rptr_gray_sync)
  );

  // ===========================================================================
  // Write pointer and storage
  // ===========================================================================

  logic     [LINK_PTR_W-1:0] wptr_gray_q;
  logic     [LINK_PTR_W-1:0] wptr_gray_d;
  logic     [LINK_PTR_W-1:0] wptr_bin;
  logic     [LINK_PTR_W-1:0] fill;
  lhs_msg_t [LINK_DEPTH-1:0] mem_q;
  logic                      push;

  assign wptr_bin   = gray_to_bin(wptr_gray_q);
  assign fill       = wptr_bin - gray_to_bin(rptr_gray_sync);
  assign wr_ready_o = link_up_o && (fill < LINK_PTR_W'(LINK_DEPTH));
  assign push       = wr_valid_i && wr_ready_o;

  // A clear wins over a write in the same cycle, and that message is lost
  // together with the rest of the FIFO.
  always_comb begin
    wptr_gray_d = wptr_gray_q;
    if (push) begin
      wptr_gray_d = ptr_next(wptr_gray_q);
    end
    if (ptr_clear) begin
      wptr_gray_d = '0;
    end
  end

  // Sampled by the peer, so cleared on the clock by the resynchronization
  // only, never by a reset of this domain (see lhs_link_resync)
  always_ff @(posedge clk_i) begin
    wptr_gray_q <= wptr_gray_d;
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wptr_bin[INDEX_W-1:0]] <= wr_data_i;
    end
  end

  // ===========================================================================
  // Crossing outputs
  // ===========================================================================

  assign fwd_o.mem       = mem_q;
  assign fwd_o.wptr_gray = wptr_gray_q;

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
  `LHS_ASSERT(write_only_when_up, push |-> link_up_o, clk_i, rst_ni)
  `LHS_ASSERT(fill_in_range, link_up_o |-> fill <= LINK_PTR_W'(LINK_DEPTH), clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(data_known, wr_data_i, push, clk_i, rst_ni)

  // Pointer
  `LHS_ASSERT(ptr_gray_step_in_up, past_valid_q && $past(link_up_o) && link_up_o |-> $countones
                                   (wptr_gray_q ^ $past(wptr_gray_q)) == int'($past(push)), clk_i,
              rst_ni)
  `LHS_ASSERT(ptr_counts_up_in_up, past_valid_q && $past(link_up_o)
                                   && link_up_o |-> wptr_bin == $past(wptr_bin) + LINK_PTR_W'($past
                                   (push)), clk_i, rst_ni)
  `LHS_ASSERT(ptr_held_or_cleared, past_valid_q && !$past(link_up_o) |-> wptr_gray_q == $past
                                   (wptr_gray_q) || wptr_gray_q == '0 || $isunknown
                                   ($past(wptr_gray_q)), clk_i, rst_ni)

  `LHS_COVER(full_seen, link_up_o && !wr_ready_o, clk_i, rst_ni)

endmodule

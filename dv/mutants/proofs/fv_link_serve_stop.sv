// =============================================================================
// fv_link_serve_stop.sv
// Link pointer whenever a half serves a peer stop
// =============================================================================

// Both link halves on free clocks and resets. Whenever a half serves a new
// peer stop, its own pointer is already clear and does not move in that
// cycle, so the pointer clear of that serve changes no state.
module fv_link_serve_stop
  import lhs_pkg::*;
(
  input logic     wr_clk,
  input logic     rd_clk,
  input logic     wr_rst_n,
  input logic     rd_rst_n,
  input logic     wr_valid,
  input lhs_msg_t wr_data,
  input logic     rd_ready
);

  link_fwd_t fwd;
  link_bwd_t bwd;
  logic      wr_ready;
  logic      wr_up;
  logic      rd_valid;
  logic      rd_up;
  lhs_msg_t  rd_data;

  lhs_link_fifo_wr u_wr (
    .clk_i     (wr_clk),
    .rst_ni    (wr_rst_n),
    .wr_valid_i(wr_valid),
    .wr_data_i (wr_data),
    .wr_ready_o(wr_ready),
    .link_up_o (wr_up),
    .fwd_o     (fwd),
    .bwd_i     (bwd)
  );

  lhs_link_fifo_rd u_rd (
    .clk_i     (rd_clk),
    .rst_ni    (rd_rst_n),
    .rd_valid_o(rd_valid),
    .rd_data_o (rd_data),
    .rd_ready_i(rd_ready),
    .link_up_o (rd_up),
    .fwd_i     (fwd),
    .bwd_o     (bwd)
  );

  // Each half powers up in reset and leaves it only after its first clock
  // edge, so every register with a reset starts from its reset value
  logic wr_clocked_q = 1'b0;
  logic rd_clocked_q = 1'b0;

  always_ff @(posedge wr_clk) begin
    wr_clocked_q <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_clocked_q <= 1'b1;
  end

  always_comb begin
    if (!wr_clocked_q) begin
      assume (!wr_rst_n);
    end
    if (!rd_clocked_q) begin
      assume (!rd_rst_n);
    end
  end

  // Serve of a peer stop
  always_comb begin
    assert (!u_wr.u_resync.serve_stop || ((u_wr.wptr_gray_q == '0) && !u_wr.push));
    assert (!u_rd.u_resync.serve_stop || ((u_rd.rptr_gray_q == '0) && !u_rd.pop));
  end

endmodule

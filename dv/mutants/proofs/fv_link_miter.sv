// =============================================================================
// fv_link_miter.sv
// Original and mutant link compared at their ports
// =============================================================================

module fv_link_miter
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

  // ===========================================================================
  // Original link
  // ===========================================================================

  link_fwd_t gold_fwd;
  link_bwd_t gold_bwd;
  logic      gold_wr_ready;
  logic      gold_wr_up;
  logic      gold_rd_valid;
  logic      gold_rd_up;
  lhs_msg_t  gold_rd_data;

  lhs_link_fifo_wr u_gold_wr (
    .clk_i     (wr_clk),
    .rst_ni    (wr_rst_n),
    .wr_valid_i(wr_valid),
    .wr_data_i (wr_data),
    .wr_ready_o(gold_wr_ready),
    .link_up_o (gold_wr_up),
    .fwd_o     (gold_fwd),
    .bwd_i     (gold_bwd)
  );

  lhs_link_fifo_rd u_gold_rd (
    .clk_i     (rd_clk),
    .rst_ni    (rd_rst_n),
    .rd_valid_o(gold_rd_valid),
    .rd_data_o (gold_rd_data),
    .rd_ready_i(rd_ready),
    .link_up_o (gold_rd_up),
    .fwd_i     (gold_fwd),
    .bwd_o     (gold_bwd)
  );

  // ===========================================================================
  // Mutant link
  // ===========================================================================

  link_fwd_t mutant_fwd;
  link_bwd_t mutant_bwd;
  logic      mutant_wr_ready;
  logic      mutant_wr_up;
  logic      mutant_rd_valid;
  logic      mutant_rd_up;
  lhs_msg_t  mutant_rd_data;

  mutant_lhs_link_fifo_wr u_mutant_wr (
    .clk_i     (wr_clk),
    .rst_ni    (wr_rst_n),
    .wr_valid_i(wr_valid),
    .wr_data_i (wr_data),
    .wr_ready_o(mutant_wr_ready),
    .link_up_o (mutant_wr_up),
    .fwd_o     (mutant_fwd),
    .bwd_i     (mutant_bwd)
  );

  mutant_lhs_link_fifo_rd u_mutant_rd (
    .clk_i     (rd_clk),
    .rst_ni    (rd_rst_n),
    .rd_valid_o(mutant_rd_valid),
    .rd_data_o (mutant_rd_data),
    .rd_ready_i(rd_ready),
    .link_up_o (mutant_rd_up),
    .fwd_i     (mutant_fwd),
    .bwd_o     (mutant_bwd)
  );

  // ===========================================================================
  // Power-up
  // ===========================================================================

  // Each half starts in reset and leaves it only after its first clock edge.
  // Registers without a reset start from the same free value in both links.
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
      assume (u_gold_wr.u_resync.stop_q == u_mutant_wr.u_resync.stop_q);
      assume (u_gold_wr.u_resync.go_q == u_mutant_wr.u_resync.go_q);
      assume (u_gold_wr.u_resync.echo_stop_q == u_mutant_wr.u_resync.echo_stop_q);
      assume (u_gold_wr.u_resync.echo_go_q == u_mutant_wr.u_resync.echo_go_q);
      assume (u_gold_wr.wptr_gray_q == u_mutant_wr.wptr_gray_q);
      assume (u_gold_wr.mem_q == u_mutant_wr.mem_q);
    end
    if (!rd_clocked_q) begin
      assume (!rd_rst_n);
      assume (u_gold_rd.u_resync.stop_q == u_mutant_rd.u_resync.stop_q);
      assume (u_gold_rd.u_resync.go_q == u_mutant_rd.u_resync.go_q);
      assume (u_gold_rd.u_resync.echo_stop_q == u_mutant_rd.u_resync.echo_stop_q);
      assume (u_gold_rd.u_resync.echo_go_q == u_mutant_rd.u_resync.echo_go_q);
      assume (u_gold_rd.rptr_gray_q == u_mutant_rd.rptr_gray_q);
    end
  end

  // ===========================================================================
  // Served peer stop
  // ===========================================================================

  // Proved on the original link by fv_link_serve_stop

  always_comb begin
    assume (!u_gold_wr.u_resync.serve_stop || ((u_gold_wr.wptr_gray_q == '0) && !u_gold_wr.push));
    assume (!u_gold_rd.u_resync.serve_stop || ((u_gold_rd.rptr_gray_q == '0) && !u_gold_rd.pop));
  end

  // ===========================================================================
  // Ports compared
  // ===========================================================================

  always_comb begin
    assert (gold_wr_ready == mutant_wr_ready);
    assert (gold_wr_up == mutant_wr_up);
    assert (gold_rd_valid == mutant_rd_valid);
    assert (gold_rd_up == mutant_rd_up);
    assert (!gold_rd_valid || (gold_rd_data == mutant_rd_data));
  end

  // ===========================================================================
  // Every register equal
  // ===========================================================================

  // Needed so that induction closes in one step

  always_comb begin
    assert (gold_fwd == mutant_fwd);
    assert (gold_bwd == mutant_bwd);
    assert (u_gold_wr.u_resync.phase_q == u_mutant_wr.u_resync.phase_q);
    assert (u_gold_wr.u_resync.count_q == u_mutant_wr.u_resync.count_q);
    assert (u_gold_wr.u_resync.stopped_q == u_mutant_wr.u_resync.stopped_q);
    assert (u_gold_wr.u_resync.u_ctrl_sync.stage_q == u_mutant_wr.u_resync.u_ctrl_sync.stage_q);
    assert (u_gold_wr.u_rptr_sync.stage_q == u_mutant_wr.u_rptr_sync.stage_q);
    assert (u_gold_rd.u_resync.phase_q == u_mutant_rd.u_resync.phase_q);
    assert (u_gold_rd.u_resync.count_q == u_mutant_rd.u_resync.count_q);
    assert (u_gold_rd.u_resync.stopped_q == u_mutant_rd.u_resync.stopped_q);
    assert (u_gold_rd.u_resync.u_ctrl_sync.stage_q == u_mutant_rd.u_resync.u_ctrl_sync.stage_q);
    assert (u_gold_rd.u_wptr_sync.stage_q == u_mutant_rd.u_wptr_sync.stage_q);
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  always_comb begin
    cover (u_gold_wr.u_resync.serve_stop);
    cover (u_gold_rd.u_resync.serve_stop);
    cover (gold_rd_valid && rd_ready && gold_wr_ready && wr_valid);
  end

endmodule

// =============================================================================
// lhs_link_resync.sv
// Reset resynchronization shared by both link FIFO halves
// =============================================================================

`include "lhs_assert.svh"

module lhs_link_resync
  import lhs_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,

  input  link_ctrl_t peer_ctrl_i,
  output link_ctrl_t ctrl_o,

  output logic       both_rst_no,
  output logic       ptr_clear_o,
  output logic       link_up_o
);

  typedef enum logic [2:0] {
    PHASE_SETTLE   = 3'd0,
    PHASE_ASK_STOP = 3'd1,
    PHASE_ASK_GO   = 3'd2,
    PHASE_HOLD     = 3'd3,
    PHASE_UP       = 3'd4
  } link_phase_e;

  localparam int unsigned        REQ_W        = 2;
  localparam int unsigned        COUNT_W      = 2;
  localparam logic [COUNT_W-1:0] SETTLE_TICKS = 2'd2;
  localparam logic [COUNT_W-1:0] HOLD_TICKS   = 2'd2;

  // ===========================================================================
  // Gray code functions
  // ===========================================================================

  function automatic logic [REQ_W-1:0] req_next(input logic [REQ_W-1:0] gray);
    return {gray[0], ~gray[1]};
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  // The request counters, their echoes and the half's pointer are reset only
  // while both domains are in reset. A reset of one domain alone must never
  // change, between clock edges, a flop that the peer samples, and a reset
  // seen only while both are in reset cannot, because the peer's
  // synchronizers are then held in reset as well. These flops hold their
  // value while rst_ni is low, so the peer may end the joint reset at any
  // time without a recovery check against this clock.
  logic both_rst_n;

  assign both_rst_n = rst_ni | peer_ctrl_i.rst_n;

  // ===========================================================================
  // Peer state seen in this domain
  // ===========================================================================

  logic [REQ_W-1:0]      peer_stop;
  logic [REQ_W-1:0]      peer_go;
  logic [REQ_W-1:0]      peer_echo_stop;
  logic [REQ_W-1:0]      peer_echo_go;

  lhs_sync #(
    .WIDTH       (4 * REQ_W),
    .RESET_VALUE ('0)
  ) u_ctrl_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    ({peer_ctrl_i.stop, peer_ctrl_i.go, peer_ctrl_i.echo_stop, peer_ctrl_i.echo_go}),
    .q_o    ({peer_stop, peer_go, peer_echo_stop, peer_echo_go})
  );

  // ===========================================================================
  // Resynchronization
  // ===========================================================================

  link_phase_e        phase_q;
  link_phase_e        phase_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               stopped_q;
  logic               stopped_d;
  logic [REQ_W-1:0]   stop_q;
  logic [REQ_W-1:0]   stop_d;
  logic [REQ_W-1:0]   go_q;
  logic [REQ_W-1:0]   go_d;
  logic [REQ_W-1:0]   echo_stop_q;
  logic [REQ_W-1:0]   echo_stop_d;
  logic [REQ_W-1:0]   echo_go_q;
  logic [REQ_W-1:0]   echo_go_d;
  logic               serve_stop;
  logic               serve_go;
  logic               ptr_clear;

  // The synchronizers refill during SETTLE, so no request is served there
  assign serve_stop = (phase_q != PHASE_SETTLE) && (peer_stop != echo_stop_q);
  assign serve_go   = (phase_q != PHASE_SETTLE) && !serve_stop && (peer_go != echo_go_q);

  always_comb begin
    phase_d     = phase_q;
    count_d     = count_q;
    stopped_d   = stopped_q;
    stop_d      = stop_q;
    go_d        = go_q;
    echo_stop_d = echo_stop_q;
    echo_go_d   = echo_go_q;
    ptr_clear   = 1'b0;

    // Peer requests
    if (serve_stop) begin
      echo_stop_d = peer_stop;
      stopped_d   = 1'b1;
      ptr_clear   = 1'b1;
      count_d     = '0;
      if (phase_q == PHASE_UP) begin
        phase_d = PHASE_HOLD;
      end
    end else if (serve_go) begin
      echo_go_d = peer_go;
      stopped_d = 1'b0;
      count_d   = '0;
    end

    // Own requests, from the phase after serving (UP may now be HOLD)
    case (phase_d)
      PHASE_SETTLE: begin
        if (count_d == SETTLE_TICKS) begin
          stop_d  = req_next(stop_q);
          phase_d = PHASE_ASK_STOP;
        end else begin
          count_d = count_d + 1'b1;
        end
      end
      PHASE_ASK_STOP: begin
        if (peer_echo_stop == stop_q) begin
          go_d      = req_next(go_q);
          ptr_clear = 1'b1;
          phase_d   = PHASE_ASK_GO;
        end
      end
      PHASE_ASK_GO: begin
        if (peer_echo_go == go_q) begin
          count_d = '0;
          phase_d = PHASE_HOLD;
        end
      end
      PHASE_HOLD: begin
        if (count_d < HOLD_TICKS) begin
          count_d = count_d + 1'b1;
        end else if (!stopped_d) begin
          phase_d = PHASE_UP;
        end
      end
      PHASE_UP: begin
      end
      default: begin
        count_d = '0;
        phase_d = PHASE_SETTLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= PHASE_SETTLE;
      count_q   <= '0;
      stopped_q <= 1'b0;
    end else begin
      phase_q   <= phase_d;
      count_q   <= count_d;
      stopped_q <= stopped_d;
    end
  end

  always_ff @(posedge clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      stop_q      <= '0;
      go_q        <= '0;
      echo_stop_q <= '0;
      echo_go_q   <= '0;
    end else begin
      stop_q      <= stop_d;
      go_q        <= go_d;
      echo_stop_q <= echo_stop_d;
      echo_go_q   <= echo_go_d;
    end
  end

  assign link_up_o = (phase_q == PHASE_UP);

  assign both_rst_no = both_rst_n;
  assign ptr_clear_o = ptr_clear;

  // ===========================================================================
  // Crossing outputs
  // ===========================================================================

  assign ctrl_o.stop      = stop_q;
  assign ctrl_o.go        = go_q;
  assign ctrl_o.echo_stop = echo_stop_q;
  assign ctrl_o.echo_go   = echo_go_q;
  assign ctrl_o.rst_n     = rst_ni;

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

  `LHS_ASSERT(up_only_when_released, link_up_o |-> !stopped_q, clk_i, rst_ni)

  // Requests and echoes
  `LHS_ASSERT(stop_gray_step, !past_valid_q ||
              $countones(stop_q ^ $past(stop_q)) <= 1, clk_i, rst_ni)
  `LHS_ASSERT(go_gray_step, !past_valid_q ||
              $countones(go_q ^ $past(go_q)) <= 1, clk_i, rst_ni)
  `LHS_ASSERT(stop_raised_after_settle, past_valid_q && stop_q != $past(stop_q) |->
              $past(phase_q) == PHASE_SETTLE, clk_i, rst_ni)
  `LHS_ASSERT(go_raised_after_stop, past_valid_q && go_q != $past(go_q) |->
              $past(phase_q) == PHASE_ASK_STOP, clk_i, rst_ni)
  `LHS_ASSERT(echo_stop_follows_peer, past_valid_q && echo_stop_q != $past(echo_stop_q) |->
              echo_stop_q == $past(peer_stop), clk_i, rst_ni)
  `LHS_ASSERT(echo_go_follows_peer, past_valid_q && echo_go_q != $past(echo_go_q) |->
              echo_go_q == $past(peer_go), clk_i, rst_ni)

  `LHS_COVER(stop_served_in_up, link_up_o && serve_stop, clk_i, rst_ni)
  `LHS_COVER(stop_served_while_asking, serve_stop &&
             (phase_q == PHASE_ASK_STOP || phase_q == PHASE_ASK_GO), clk_i, rst_ni)

endmodule

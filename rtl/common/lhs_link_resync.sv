// =============================================================================
// lhs_link_resync.sv
// Reset resynchronization shared by both link FIFO halves
// =============================================================================

`include "lhs_assert.svh"

module lhs_link_resync
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  link_ctrl_t peer_ctrl_i,
  output link_ctrl_t ctrl_o,

  output logic ptr_clear_o,
  output logic link_up_o
);

  typedef enum logic [2:0] {
    PHASE_SETTLE   = 3'd0,
    PHASE_ASK_STOP = 3'd1,
    PHASE_ASK_GO   = 3'd2,
    PHASE_HOLD     = 3'd3,
    PHASE_UP       = 3'd4
  } link_phase_e;

  localparam int unsigned REQ_W = 2;
  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] SETTLE_TICKS = 2'd2;
  localparam logic [COUNT_W-1:0] HOLD_TICKS = 2'd2;

  // ===========================================================================
  // Gray code functions
  // ===========================================================================

  function automatic logic [REQ_W-1:0] req_next(input logic [REQ_W-1:0] gray);
    return {gray[0], ~gray[1]};
  endfunction

  // ===========================================================================
  // Peer state seen in this domain
  // ===========================================================================

  logic [REQ_W-1:0] peer_stop;
  logic [REQ_W-1:0] peer_go;
  logic [REQ_W-1:0] peer_echo_stop;
  logic [REQ_W-1:0] peer_echo_go;
  logic             peer_pending;
  logic             peer_held;

  lhs_sync #(
    .WIDTH      (4 * REQ_W + 2),
    .RESET_VALUE('0)
  ) u_ctrl_sync (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .d_i({
      peer_ctrl_i.stop,
      peer_ctrl_i.go,
      peer_ctrl_i.echo_stop,
      peer_ctrl_i.echo_go,
      peer_ctrl_i.pending,
      peer_ctrl_i.held
    }),
    .q_o({peer_stop, peer_go, peer_echo_stop, peer_echo_go, peer_pending, peer_held})
  );

  // ===========================================================================
  // Hold and clear
  // ===========================================================================

  // A reset of either side holds both halves down until each has cleared its
  // requests, echoes and pointer. pending_q marks this half's own reset until
  // its clear, and held_q tells the peer that this half is down and has
  // cleared, or is still in reset. A half clears only while it sees the peer
  // held, so the peer never uses a copy taken while the values change, and a
  // half leaves the hold only once neither side is pending.
  logic pending_q;
  logic held_q;
  logic hold;
  logic clear;

  assign hold  = pending_q || peer_pending;
  assign clear = hold && peer_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b1;
      held_q    <= 1'b1;
    end else begin
      if (clear) begin
        pending_q <= 1'b0;
      end
      held_q <= hold && (clear || held_q);
    end
  end

  // ===========================================================================
  // Resynchronization
  // ===========================================================================

  link_phase_e               phase_q;
  link_phase_e               phase_d;
  logic        [COUNT_W-1:0] count_q;
  logic        [COUNT_W-1:0] count_d;
  logic                      stopped_q;
  logic                      stopped_d;
  logic        [  REQ_W-1:0] stop_q;
  logic        [  REQ_W-1:0] stop_d;
  logic        [  REQ_W-1:0] go_q;
  logic        [  REQ_W-1:0] go_d;
  logic        [  REQ_W-1:0] echo_stop_q;
  logic        [  REQ_W-1:0] echo_stop_d;
  logic        [  REQ_W-1:0] echo_go_q;
  logic        [  REQ_W-1:0] echo_go_d;
  logic                      serve_stop;
  logic                      serve_go;
  logic                      ptr_clear;

  // The synchronizers refill during SETTLE, so no request is served there
  assign serve_stop = !hold && (phase_q != PHASE_SETTLE) && (peer_stop != echo_stop_q);
  assign serve_go   = !hold && (phase_q != PHASE_SETTLE) && !serve_stop && (peer_go != echo_go_q);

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

    // A hold restarts the resynchronization and keeps every request
    if (hold) begin
      phase_d     = PHASE_SETTLE;
      count_d     = '0;
      stopped_d   = 1'b0;
      stop_d      = stop_q;
      go_d        = go_q;
      echo_stop_d = echo_stop_q;
      echo_go_d   = echo_go_q;
      ptr_clear   = 1'b0;
    end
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

  // The peer samples these flops, so a reset of this domain alone must not
  // change them between clock edges. They take no asynchronous reset and are
  // cleared on the clock while both halves are held, also after power-up,
  // before any of them is used.
  always_ff @(posedge clk_i) begin
    if (clear) begin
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

  assign link_up_o        = (phase_q == PHASE_UP);

  assign ptr_clear_o      = ptr_clear || clear;

  // ===========================================================================
  // Crossing outputs
  // ===========================================================================

  assign ctrl_o.stop      = stop_q;
  assign ctrl_o.go        = go_q;
  assign ctrl_o.echo_stop = echo_stop_q;
  assign ctrl_o.echo_go   = echo_go_q;
  assign ctrl_o.pending   = pending_q;
  assign ctrl_o.held      = held_q;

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

  // Hold and clear
  `LHS_ASSERT(down_while_held, hold |=> !link_up_o, clk_i, rst_ni)
  `LHS_ASSERT(known_once_cleared, !pending_q |-> !$isunknown({stop_q, go_q, echo_stop_q, echo_go_q}
                                                                ), clk_i, rst_ni)

  // Requests and echoes
  `LHS_ASSERT(stop_gray_step, !past_valid_q || $past(clear) || $past(pending_q) || $countones
              (stop_q ^ $past(stop_q)) <= 1, clk_i, rst_ni)
  `LHS_ASSERT(go_gray_step, !past_valid_q || $past(clear) || $past(pending_q) || $countones
              (go_q ^ $past(go_q)) <= 1, clk_i, rst_ni)
  `LHS_ASSERT(stop_raised_after_settle, past_valid_q && !$past(clear) && !$past(pending_q)
                                        && stop_q != $past(stop_q) |-> $past(phase_q)
                                        == PHASE_SETTLE, clk_i, rst_ni)
  `LHS_ASSERT(go_raised_after_stop, past_valid_q && !$past(clear) && !$past(pending_q)
                                    && go_q != $past(go_q) |-> $past(phase_q) == PHASE_ASK_STOP,
              clk_i, rst_ni)
  `LHS_ASSERT(echo_stop_follows_peer, past_valid_q && !$past(clear) && !$past(pending_q)
                                      && echo_stop_q != $past(echo_stop_q) |-> echo_stop_q == $past
                                      (peer_stop), clk_i, rst_ni)
  `LHS_ASSERT(echo_go_follows_peer,
              past_valid_q && !$past(clear) && !$past(pending_q) && echo_go_q != $past(echo_go_q)
              |-> echo_go_q == $past(peer_go), clk_i, rst_ni)

  `LHS_COVER(stop_served_in_up, link_up_o && serve_stop, clk_i, rst_ni)
  `LHS_COVER(held_by_peer, hold && !pending_q, clk_i, rst_ni)
  `LHS_COVER(stop_served_while_asking,
             serve_stop && (phase_q == PHASE_ASK_STOP || phase_q == PHASE_ASK_GO), clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_link_fifo_rd.sv
// Reader half of the asynchronous link FIFO
// =============================================================================

`include "lhs_assert.svh"

module lhs_link_fifo_rd
  import lhs_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  output logic      rd_valid_o,
  output lhs_msg_t  rd_data_o,
  input  logic      rd_ready_i,
  output logic      link_up_o,

  input  link_fwd_t fwd_i,
  output link_bwd_t bwd_o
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
  localparam int unsigned        INDEX_W      = LINK_PTR_W - 1;
  localparam logic [COUNT_W-1:0] SETTLE_TICKS = 2'd2;
  localparam logic [COUNT_W-1:0] HOLD_TICKS   = 2'd2;

  // ===========================================================================
  // Gray code functions
  // ===========================================================================

  function automatic logic [REQ_W-1:0] req_next(input logic [REQ_W-1:0] gray);
    return {gray[0], ~gray[1]};
  endfunction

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
  // Resets
  // ===========================================================================

  // The request counters, their echoes and the read pointer are reset only
  // while both domains are in reset. A reset of one domain alone must never
  // change, between clock edges, a flop that the peer samples, and a reset
  // seen only while both are in reset cannot, because the peer's
  // synchronizers are then held in reset as well. These flops hold their
  // value while rst_ni is low, so the peer may end the joint reset at any
  // time without a recovery check against this clock.
  logic both_rst_n;

  assign both_rst_n = rst_ni | fwd_i.ctrl.rst_n;

  // ===========================================================================
  // Writer state seen in this domain
  // ===========================================================================

  logic [REQ_W-1:0]      peer_stop;
  logic [REQ_W-1:0]      peer_go;
  logic [REQ_W-1:0]      peer_echo_stop;
  logic [REQ_W-1:0]      peer_echo_go;
  logic [LINK_PTR_W-1:0] wptr_gray_sync;

  lhs_sync #(
    .WIDTH       (4 * REQ_W),
    .RESET_VALUE ('0)
  ) u_ctrl_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    ({fwd_i.ctrl.stop, fwd_i.ctrl.go, fwd_i.ctrl.echo_stop, fwd_i.ctrl.echo_go}),
    .q_o    ({peer_stop, peer_go, peer_echo_stop, peer_echo_go})
  );

  lhs_sync #(
    .WIDTH       (LINK_PTR_W),
    .RESET_VALUE ('0)
  ) u_wptr_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (fwd_i.wptr_gray),
    .q_o    (wptr_gray_sync)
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

  always_ff @(posedge clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      rptr_gray_q <= '0;
    end else begin
      rptr_gray_q <= rptr_gray_d;
    end
  end

  // ===========================================================================
  // Crossing outputs
  // ===========================================================================

  assign bwd_o.rptr_gray      = rptr_gray_q;
  assign bwd_o.ctrl.stop      = stop_q;
  assign bwd_o.ctrl.go        = go_q;
  assign bwd_o.ctrl.echo_stop = echo_stop_q;
  assign bwd_o.ctrl.echo_go   = echo_go_q;
  assign bwd_o.ctrl.rst_n     = rst_ni;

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
  `LHS_ASSERT(up_only_when_released, link_up_o |-> !stopped_q, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(data_known, rd_data_o, rd_valid_o, clk_i, rst_ni)
  `LHS_ASSERT(offer_held, rd_valid_o && !rd_ready_i |=>
              !link_up_o || (rd_valid_o && $stable(rd_data_o)), clk_i, rst_ni)

  // Pointer
  `LHS_ASSERT(ptr_gray_step_in_up, past_valid_q && $past(link_up_o) && link_up_o |->
              $countones(rptr_gray_q ^ $past(rptr_gray_q)) == int'($past(pop)), clk_i, rst_ni)
  `LHS_ASSERT(ptr_counts_up_in_up, past_valid_q && $past(link_up_o) && link_up_o |->
              rptr_bin == $past(rptr_bin) + LINK_PTR_W'($past(pop)), clk_i, rst_ni)
  `LHS_ASSERT(ptr_held_or_cleared, past_valid_q && !$past(link_up_o) |->
              rptr_gray_q == $past(rptr_gray_q) || rptr_gray_q == '0, clk_i, rst_ni)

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

  `LHS_COVER(backpressure_seen, rd_valid_o && !rd_ready_i, clk_i, rst_ni)
  `LHS_COVER(stop_served_in_up, link_up_o && serve_stop, clk_i, rst_ni)
  `LHS_COVER(stop_served_while_asking, serve_stop &&
             (phase_q == PHASE_ASK_STOP || phase_q == PHASE_ASK_GO), clk_i, rst_ni)

endmodule

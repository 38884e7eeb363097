// =============================================================================
// lhs_link_fifo_rd.sv
// Reader half of the asynchronous link FIFO
// =============================================================================

`include "lhs_assert.svh"

module lhs_link_fifo_rd
  import lhs_pkg::*;
#(
  parameter int unsigned SETTLE_CYCLES = 16
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  output logic      rd_valid_o,
  output lhs_msg_t  rd_data_o,
  input  logic      rd_ready_i,
  output logic      link_up_o,

  input  link_fwd_t fwd_i,
  output link_bwd_t bwd_o
);

  typedef enum logic [1:0] {
    LINK_DOWN = 2'd0,
    LINK_WAIT = 2'd1,
    LINK_UP   = 2'd2
  } link_state_e;

  localparam int unsigned SETTLE_W    = $clog2(2 * SETTLE_CYCLES);
  localparam int unsigned INDEX_W     = LINK_PTR_W - 1;
  localparam logic [SETTLE_W-1:0] CLEAR_FROM  = SETTLE_W'(SETTLE_CYCLES);
  localparam logic [SETTLE_W-1:0] SETTLE_LAST = SETTLE_W'(2 * SETTLE_CYCLES - 1);

  // ===========================================================================
  // Writer state seen in this domain
  // ===========================================================================

  logic [LINK_PTR_W-1:0] wptr_gray_sync;
  logic                  peer_alive;

  lhs_sync #(
    .WIDTH       (LINK_PTR_W),
    .RESET_VALUE ('0)
  ) u_wptr_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (fwd_i.wptr_gray),
    .q_o    (wptr_gray_sync)
  );

  lhs_sync #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_alive_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (fwd_i.alive),
    .q_o    (peer_alive)
  );

  // ===========================================================================
  // Link state
  // ===========================================================================

  // Same settle scheme as the writer half: the read pointer is frozen for
  // SETTLE_CYCLES, then cleared for SETTLE_CYCLES before alive rises. The
  // writer's clock may be at most four times slower than this one.
  link_state_e           state_q;
  link_state_e           state_d;
  logic [SETTLE_W-1:0]   settle_q;
  logic [SETTLE_W-1:0]   settle_d;
  logic                  alive_q;
  logic                  ptr_clear;

  always_comb begin
    state_d  = state_q;
    settle_d = settle_q;
    unique case (state_q)
      LINK_DOWN: begin
        settle_d = settle_q + 1'b1;
        if (settle_q == SETTLE_LAST) begin
          settle_d = settle_q;
          state_d  = LINK_WAIT;
        end
      end
      // A low alive seen in WAIT belongs to a peer that is still settling
      // and comes up on its own, so it does not restart this half.
      LINK_WAIT: begin
        if (peer_alive) begin
          state_d = LINK_UP;
        end
      end
      LINK_UP: begin
        if (!peer_alive) begin
          state_d  = LINK_DOWN;
          settle_d = '0;
        end
      end
      default: begin
        state_d  = LINK_DOWN;
        settle_d = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= LINK_DOWN;
      settle_q <= '0;
      alive_q  <= 1'b0;
    end else begin
      state_q  <= state_d;
      settle_q <= settle_d;
      alive_q  <= (state_d != LINK_DOWN);
    end
  end

  assign ptr_clear = (state_q == LINK_DOWN) && (settle_q >= CLEAR_FROM);
  assign link_up_o = (state_q == LINK_UP);

  // ===========================================================================
  // Read pointer and read port
  // ===========================================================================

  // No asynchronous reset on the pointer, for the same reason as the writer's.
  logic [LINK_PTR_W-1:0] rptr_q;
  logic [LINK_PTR_W-1:0] rptr_gray_q;
  logic [LINK_PTR_W-1:0] rptr_next;
  logic                  empty;
  logic                  pop;

  assign empty      = (rptr_gray_q == wptr_gray_sync);
  assign rd_valid_o = (state_q == LINK_UP) && !empty;
  assign pop        = rd_valid_o && rd_ready_i;
  assign rptr_next  = rptr_q + 1'b1;

  // The entry under the read pointer was written at least two clock edges
  // before its write pointer was seen here, so it is read without a register.
  assign rd_data_o  = fwd_i.mem[rptr_q[INDEX_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (ptr_clear) begin
      rptr_q      <= '0;
      rptr_gray_q <= '0;
    end else if (pop) begin
      rptr_q      <= rptr_next;
      rptr_gray_q <= rptr_next ^ (rptr_next >> 1);
    end
  end

  assign bwd_o.rptr_gray = rptr_gray_q;
  assign bwd_o.alive     = alive_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(valid_only_when_up, rd_valid_o |-> link_up_o, clk_i, rst_ni)
  `LHS_ASSERT(alive_matches_state, alive_q == (state_q != LINK_DOWN), clk_i, rst_ni)
  `LHS_ASSERT(gray_one_step, link_up_o && $past(link_up_o) |->
              $countones(rptr_gray_q ^ $past(rptr_gray_q)) <= 1, clk_i, rst_ni)
  `LHS_ASSERT(frozen_while_settling, (state_q == LINK_DOWN) && !ptr_clear |=>
              rptr_gray_q === $past(rptr_gray_q), clk_i, rst_ni)
  `LHS_ASSERT(cleared_before_alive, $rose(alive_q) |-> rptr_gray_q == '0, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(data_known, rd_data_o, rd_valid_o, clk_i, rst_ni)
  `LHS_ASSERT(offer_held, rd_valid_o && !rd_ready_i |=>
              !link_up_o || (rd_valid_o && $stable(rd_data_o)), clk_i, rst_ni)
  `LHS_COVER(backpressure_seen, rd_valid_o && !rd_ready_i, clk_i, rst_ni)

endmodule

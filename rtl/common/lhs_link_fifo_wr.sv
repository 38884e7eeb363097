// =============================================================================
// lhs_link_fifo_wr.sv
// Writer half of the asynchronous link FIFO
// =============================================================================

`include "lhs_assert.svh"

module lhs_link_fifo_wr
  import lhs_pkg::*;
#(
  parameter int unsigned SETTLE_CYCLES = 16
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  input  logic      wr_valid_i,
  input  lhs_msg_t  wr_data_i,
  output logic      wr_ready_o,
  output logic      link_up_o,

  output link_fwd_t fwd_o,
  input  link_bwd_t bwd_i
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
  // Reader state seen in this domain
  // ===========================================================================

  logic [LINK_PTR_W-1:0] rptr_gray_sync;
  logic                  peer_alive;

  lhs_sync #(
    .WIDTH       (LINK_PTR_W),
    .RESET_VALUE ('0)
  ) u_rptr_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (bwd_i.rptr_gray),
    .q_o    (rptr_gray_sync)
  );

  lhs_sync #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_alive_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (bwd_i.alive),
    .q_o    (peer_alive)
  );

  // ===========================================================================
  // Link state
  // ===========================================================================

  // DOWN lasts 2 x SETTLE_CYCLES. The pointer is frozen in the first half so
  // that a reader still in UP sees no movement before it has seen alive fall,
  // and it is cleared in the second half so that the cleared value has
  // reached the reader before alive rises. Both halves assume that the
  // reader's clock is no more than four times slower than this one.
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
  // Write pointer and storage
  // ===========================================================================

  // Neither has an asynchronous reset: a reset here must never move a value
  // that the reader samples between its clock edges.
  logic [LINK_PTR_W-1:0]     wptr_q;
  logic [LINK_PTR_W-1:0]     wptr_gray_q;
  logic [LINK_PTR_W-1:0]     wptr_next;
  lhs_msg_t [LINK_DEPTH-1:0] mem_q;
  logic                      full;
  logic                      push;

  assign full       = (wptr_gray_q == {~rptr_gray_sync[LINK_PTR_W-1 -: 2],
                                       rptr_gray_sync[LINK_PTR_W-3:0]});
  assign wr_ready_o = (state_q == LINK_UP) && !full;
  assign push       = wr_valid_i && wr_ready_o;
  assign wptr_next  = wptr_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (ptr_clear) begin
      wptr_q      <= '0;
      wptr_gray_q <= '0;
    end else if (push) begin
      wptr_q      <= wptr_next;
      wptr_gray_q <= wptr_next ^ (wptr_next >> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wptr_q[INDEX_W-1:0]] <= wr_data_i;
    end
  end

  assign fwd_o.mem       = mem_q;
  assign fwd_o.wptr_gray = wptr_gray_q;
  assign fwd_o.alive     = alive_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LINK_PTR_W-1:0] rptr_sync_bin;
  logic [LINK_PTR_W-1:0] fill;

  always_comb begin
    rptr_sync_bin = '0;
    for (int i = LINK_PTR_W - 1; i >= 0; i--) begin
      rptr_sync_bin[i] = rptr_gray_sync[i] ^ ((i == LINK_PTR_W - 1) ? 1'b0 : rptr_sync_bin[i+1]);
    end
  end

  assign fill = wptr_q - rptr_sync_bin;
`endif

  `LHS_ASSERT(ready_only_when_up, wr_ready_o |-> link_up_o, clk_i, rst_ni)
  `LHS_ASSERT(alive_matches_state, alive_q == (state_q != LINK_DOWN), clk_i, rst_ni)
  `LHS_ASSERT(fill_in_range, link_up_o |-> fill <= LINK_PTR_W'(LINK_DEPTH), clk_i, rst_ni)
  `LHS_ASSERT(gray_one_step, link_up_o && $past(link_up_o) |->
              $countones(wptr_gray_q ^ $past(wptr_gray_q)) <= 1, clk_i, rst_ni)
  `LHS_ASSERT(frozen_while_settling, (state_q == LINK_DOWN) && !ptr_clear |=>
              wptr_gray_q === $past(wptr_gray_q), clk_i, rst_ni)
  `LHS_ASSERT(cleared_before_alive, $rose(alive_q) |-> wptr_gray_q == '0, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(data_known, wr_data_i, push, clk_i, rst_ni)
  `LHS_COVER(full_seen, link_up_o && full, clk_i, rst_ni)

endmodule

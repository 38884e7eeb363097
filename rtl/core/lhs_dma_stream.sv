// =============================================================================
// lhs_dma_stream.sv
// Mask, seed and expected read streams of one partition
// =============================================================================

`include "lhs_assert.svh"

module lhs_dma_stream
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Session streams
  input logic                    start_i,
  input logic [       TAG_W-1:0] tag_i,
  input logic [  AXI_ADDR_W-1:0] seed_addr_i,
  input logic [     WORDS_W-1:0] seed_words_i,
  input logic [  AXI_ADDR_W-1:0] mask_addr_i,
  input logic [MASK_BEATS_W-1:0] mask_beats_i,
  input logic [  AXI_ADDR_W-1:0] exp_addr_i,
  input logic [     WORDS_W-1:0] exp_words_i,
  input logic                    stop_i,
  input logic                    fail_i,

  // Credits returned by the engine
  input logic        seed_credit_i,
  input logic        exp_credit_i,
  input logic [15:0] credit_count_i,

  // Next burst
  input  logic                   issue_i,
  output logic                   ready_o,
  output dma_burst_t             burst_o,
  output logic       [TAG_W-1:0] tag_o,
  output logic                   active_o,
  output logic                   mask_open_o
);

  localparam logic [LEN_W-1:0] MAX_LEN = LEN_W'(AXI_MAX_BURST);

  // ===========================================================================
  // Stream state
  // ===========================================================================

  logic                           active_q;
  logic                           failed_q;
  logic                           busy_q;
  logic                           last_exp_q;
  logic       [        TAG_W-1:0] tag_q;
  logic       [   AXI_ADDR_W-1:0] mask_addr_q;
  logic       [ MASK_BEATS_W-1:0] mask_left_q;
  logic       [   AXI_ADDR_W-1:0] seed_addr_q;
  logic       [      WORDS_W-1:0] seed_left_q;
  logic       [SEED_CREDIT_W-1:0] seed_credit_q;
  logic       [   AXI_ADDR_W-1:0] exp_addr_q;
  logic       [      WORDS_W-1:0] exp_left_q;
  logic       [ EXP_CREDIT_W-1:0] exp_credit_q;

  logic                           want_q;
  logic                           want_d;
  dma_burst_t                     burst_q;
  dma_burst_t                     burst_d;

  // ===========================================================================
  // Next burst, computed one cycle ahead
  // ===========================================================================

  function automatic logic [LEN_W-1:0] cap_len(input logic [WORDS_W-1:0] count);
    return (count >= WORDS_W'(AXI_MAX_BURST)) ? MAX_LEN : count[LEN_W-1:0];
  endfunction

  // Beats left before the next 4 KB boundary, capped at one full burst
  function automatic logic [LEN_W-1:0] page_len(input logic [11:3] word);
    return (word[11:7] == 5'b11111) ? (MAX_LEN - LEN_W'(word[6:3])) : MAX_LEN;
  endfunction

  function automatic logic [LEN_W-1:0] min_len(input logic [LEN_W-1:0] a,
                                               input logic [LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic                  mask_ok;
  logic                  seed_ok;
  logic                  exp_ok;
  logic                  take_seed;
  logic [     LEN_W-1:0] left_len;
  logic [     LEN_W-1:0] credit_len;
  logic [AXI_ADDR_W-1:0] next_addr;

  assign mask_ok   = (mask_left_q != '0);
  assign seed_ok   = (seed_left_q != '0) && (seed_credit_q != '0);
  assign exp_ok    = (exp_left_q != '0) && (exp_credit_q != '0);
  assign take_seed = seed_ok && (!exp_ok || last_exp_q);

  always_comb begin
    burst_d.kind = RD_MASK;
    next_addr    = mask_addr_q;
    left_len     = cap_len(WORDS_W'(mask_left_q));
    credit_len   = MAX_LEN;
    if (!mask_ok && take_seed) begin
      burst_d.kind = RD_SEED;
      next_addr    = seed_addr_q;
      left_len     = cap_len(seed_left_q);
      credit_len   = cap_len(WORDS_W'(seed_credit_q));
    end else if (!mask_ok && exp_ok) begin
      burst_d.kind = RD_EXP;
      next_addr    = exp_addr_q;
      left_len     = cap_len(exp_left_q);
      credit_len   = cap_len(WORDS_W'(exp_credit_q));
    end
    burst_d.addr = next_addr;
    burst_d.len  = min_len(min_len(left_len, credit_len), page_len(next_addr[11:3]));
    want_d       = mask_ok || seed_ok || exp_ok;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q  <= 1'b0;
      burst_q <= '0;
    end else begin
      want_q  <= want_d;
      burst_q <= burst_d;
    end
  end

  // The precomputed burst is one cycle old, so a partition that issued or
  // restarted in the last cycle waits one cycle for a fresh one. A read error
  // blocks the partition from the cycle it is reported.
  assign ready_o     = want_q && active_q && !failed_q && !fail_i && !busy_q;
  assign burst_o     = burst_q;
  assign tag_o       = tag_q;
  assign active_o    = active_q;
  // The mask stream stays open after a read error, so mask_done never rises
  // for a session whose mask beats were dropped.
  assign mask_open_o = mask_ok || failed_q;

  // Addresses are word aligned
  logic unused_addr_bits;
  assign unused_addr_bits = ^{seed_addr_i[2:0], mask_addr_i[2:0], exp_addr_i[2:0]};

  // ===========================================================================
  // Update on start, issue and credit return
  // ===========================================================================

  logic [ AXI_ADDR_W-1:0] step_bytes;
  logic                   seed_return;
  logic                   exp_return;
  logic [SEED_CREDIT_W:0] seed_credit_sum;
  logic [ EXP_CREDIT_W:0] exp_credit_sum;
  logic [SEED_CREDIT_W:0] seed_credit_next;
  logic [ EXP_CREDIT_W:0] exp_credit_next;

  assign step_bytes  = AXI_ADDR_W'({burst_q.len, 3'b000});
  assign seed_return = seed_credit_i && active_q;
  assign exp_return  = exp_credit_i && active_q;

  // The returned credit is added first and the issued burst taken off last,
  // so the issue, which comes through the read arbitration, only selects.
  always_comb begin
    seed_credit_sum = {1'b0, seed_credit_q};
    exp_credit_sum  = {1'b0, exp_credit_q};
    if (seed_return) begin
      seed_credit_sum = seed_credit_sum + credit_count_i[SEED_CREDIT_W:0];
    end
    if (exp_return) begin
      exp_credit_sum = exp_credit_sum + credit_count_i[EXP_CREDIT_W:0];
    end
    seed_credit_next = seed_credit_sum;
    exp_credit_next  = exp_credit_sum;
    if (issue_i && (burst_q.kind == RD_SEED)) begin
      seed_credit_next = seed_credit_sum - (SEED_CREDIT_W + 1)'(burst_q.len);
    end
    if (issue_i && (burst_q.kind == RD_EXP)) begin
      exp_credit_next = exp_credit_sum - (EXP_CREDIT_W + 1)'(burst_q.len);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      failed_q      <= 1'b0;
      busy_q        <= 1'b0;
      last_exp_q    <= 1'b1;
      tag_q         <= '0;
      mask_addr_q   <= '0;
      mask_left_q   <= '0;
      seed_addr_q   <= '0;
      seed_left_q   <= '0;
      seed_credit_q <= '0;
      exp_addr_q    <= '0;
      exp_left_q    <= '0;
      exp_credit_q  <= '0;
    end else begin
      busy_q <= issue_i || start_i;

      if (start_i) begin
        active_q      <= 1'b1;
        failed_q      <= 1'b0;
        last_exp_q    <= 1'b1;
        tag_q         <= tag_i;
        mask_addr_q   <= {mask_addr_i[AXI_ADDR_W-1:3], 3'b000};
        mask_left_q   <= mask_beats_i;
        seed_addr_q   <= {seed_addr_i[AXI_ADDR_W-1:3], 3'b000};
        seed_left_q   <= seed_words_i;
        seed_credit_q <= SEED_CREDIT_W'(SEED_CREDIT_INIT);
        exp_addr_q    <= {exp_addr_i[AXI_ADDR_W-1:3], 3'b000};
        exp_left_q    <= exp_words_i;
        exp_credit_q  <= EXP_CREDIT_W'(EXP_CREDIT_INIT);
      end else begin
        if (stop_i) begin
          active_q <= 1'b0;
        end
        if (fail_i) begin
          failed_q <= 1'b1;
        end

        if (issue_i && (burst_q.kind == RD_MASK)) begin
          mask_addr_q <= mask_addr_q + step_bytes;
          mask_left_q <= mask_left_q - MASK_BEATS_W'(burst_q.len);
        end
        if (issue_i && (burst_q.kind == RD_SEED)) begin
          seed_addr_q <= seed_addr_q + step_bytes;
          seed_left_q <= seed_left_q - WORDS_W'(burst_q.len);
          last_exp_q  <= 1'b0;
        end
        if (issue_i && (burst_q.kind == RD_EXP)) begin
          exp_addr_q <= exp_addr_q + step_bytes;
          exp_left_q <= exp_left_q - WORDS_W'(burst_q.len);
          last_exp_q <= 1'b1;
        end

        seed_credit_q <= seed_credit_next[SEED_CREDIT_W-1:0];
        exp_credit_q  <= exp_credit_next[EXP_CREDIT_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_issue_ready, !issue_i || ready_o, clk_i, rst_ni)
  `LHS_ASSERT(a_len_nonzero, !ready_o || (burst_o.len != '0), clk_i, rst_ni)
  `LHS_ASSERT(a_len_max, !ready_o || (burst_o.len <= MAX_LEN), clk_i, rst_ni)
  `LHS_ASSERT(
      a_no_page_cross,
      !ready_o || ((burst_o.addr[11:0] + 12'({burst_o.len, 3'b000}) - 12'd1) >= burst_o.addr[11:0]),
      clk_i, rst_ni)
  `LHS_ASSERT(a_seed_credit_bound,
              start_i || (seed_credit_next <= (SEED_CREDIT_W + 1)'(SEED_CREDIT_INIT)), clk_i,
              rst_ni)
  `LHS_ASSERT(a_exp_credit_bound,
              start_i || (exp_credit_next <= (EXP_CREDIT_W + 1)'(EXP_CREDIT_INIT)), clk_i, rst_ni)
  `LHS_ASSERT(a_credit_count_range,
              !(seed_return || exp_return) || (credit_count_i <= 16'(SEED_CREDIT_INIT)), clk_i,
              rst_ni)

endmodule

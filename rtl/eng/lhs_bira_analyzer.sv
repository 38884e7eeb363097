// =============================================================================
// lhs_bira_analyzer.sv
// One spare ordering of the repair analysis
// =============================================================================

`include "lhs_assert.svh"

module lhs_bira_analyzer
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Start of a memory
  input logic                           init_i,
  input logic                           enable_i,
  input lhs_repair_t                    prior_i,
  input bira_step_t  [BIRA_LETTERS-1:0] plan_i,

  // Fail under decision
  input logic       fail_valid_i,
  input bira_fail_t fail_i,

  // Next fail, and its fields compared with those of the fail under decision.
  // The bits come as the eight entries of the two halves ahead of the merge,
  // with the entry that each kept bit takes.
  input logic [ MEM_ADDR_W-1:0]                  next_row_i,
  input logic                                    next_more_i,
  input logic                                    next_same_row_i,
  input logic [2*BIRA_BITS-1:0]                  entry_valid_i,
  input logic [2*BIRA_BITS-1:0][  MEM_BIT_W-1:0] entry_index_i,
  input logic [2*BIRA_BITS-1:0][  BIRA_BITS-1:0] entry_same_bit_i,
  input logic [  BIRA_BITS-1:0][2*BIRA_BITS-1:0] next_from_i,

  // Analyzer state
  output logic                          live_o,
  output logic        [BIRA_USED_W-1:0] used_o,
  output lhs_repair_t                   word_o
);

  localparam int unsigned STEP_W = $bits(bira_step_t);
  localparam int unsigned ENTRIES = 2 * BIRA_BITS;

  // ===========================================================================
  // State
  // ===========================================================================

  // plan_q holds the letters not yet taken, the next one in entry 0. The
  // cover test of the fail under decision was made a cycle ahead, against
  // the entries that it now meets (row_hit_q, uncovered_q, io_hit_q).
  lhs_repair_t                    word_q;
  lhs_repair_t                    word_d;
  bira_step_t  [BIRA_LETTERS-1:0] plan_q;
  bira_step_t  [BIRA_LETTERS-1:0] plan_d;
  logic                           live_q;
  logic                           live_d;
  logic        [ BIRA_USED_W-1:0] used_q;
  logic        [ BIRA_USED_W-1:0] used_d;
  logic                           row_hit_q;
  logic                           row_hit_d;
  logic        [   BIRA_BITS-1:0] uncovered_q;
  logic        [   BIRA_BITS-1:0] uncovered_d;
  logic                           io_hit_q;
  logic                           io_hit_d;

  // ===========================================================================
  // Lowest uncovered bits
  // ===========================================================================

  // With two IOs at most, a fail is covered by IOs only if one or two of its
  // bits are left uncovered, and those are always among the four kept.
  logic                           covered;
  logic        [   BIRA_BITS-1:0] first;
  logic        [   BIRA_BITS-1:0] second;
  logic                           one_left;
  logic                           two_left;
  logic        [   MEM_BIT_W-1:0] first_bit;
  logic        [   MEM_BIT_W-1:0] second_bit;

  always_comb begin
    logic [BIRA_BITS-1:0] above_first;
    first       = uncovered_q & ~(uncovered_q - BIRA_BITS'(1));
    above_first = uncovered_q & ~first;
    second      = above_first & ~(above_first - BIRA_BITS'(1));
    covered     = row_hit_q || io_hit_q;
    one_left    = !fail_i.more && (first != '0) && (above_first == '0);
    two_left    = !fail_i.more && (second != '0) && ((above_first & ~second) == '0);

    first_bit   = '0;
    second_bit  = '0;
    for (int k = 0; k < BIRA_BITS; k++) begin
      first_bit |= first[k] ? fail_i.bit_index[k] : '0;
      second_bit |= second[k] ? fail_i.bit_index[k] : '0;
    end
  end

  // ===========================================================================
  // Letters taken
  // ===========================================================================

  // A fail takes every letter that it needs in its cycle: IO letters take the
  // lowest uncovered bits in turn until it is covered, and a row letter always
  // covers it. With two IOs a row letter ends the run by the third letter.
  logic                   take;
  logic                   row_first;
  logic                   io_first;
  logic                   row_second;
  logic                   io_second;
  logic                   row_third;
  logic                   dies;
  logic                   row_take;
  logic [SPARE_IDX_W-1:0] row_spare;
  logic [BIRA_USED_W-1:0] taken;

  always_comb begin
    take = fail_valid_i && live_q && !covered;
    row_first = (plan_q[0].letter == LETTER_ROW);
    io_first = (plan_q[0].letter == LETTER_IO);
    row_second = io_first && !one_left && (plan_q[1].letter == LETTER_ROW);
    io_second = io_first && !one_left && (plan_q[1].letter == LETTER_IO);
    row_third = io_second && !two_left && (plan_q[2].letter == LETTER_ROW);
    dies       = !(row_first || (io_first && one_left) || row_second ||
                   (io_second && two_left) || row_third);

    row_take = take && (row_first || row_second || row_third);
    row_spare = row_first ? plan_q[0].spare : row_second ? plan_q[1].spare : plan_q[2].spare;

    taken      = row_third ? BIRA_USED_W'(3) : (row_second || io_second) ? BIRA_USED_W'(2) :
        BIRA_USED_W'(1);
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [MEM_SPARES_MAX-1:0] row_write;
  logic [MEM_SPARES_MAX-1:0] io_write_first;
  logic [MEM_SPARES_MAX-1:0] io_write_second;

  always_comb begin
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      row_write[n]       = row_take && (row_spare == SPARE_IDX_W'(n));
      io_write_first[n]  = take && io_first && (plan_q[0].spare == SPARE_IDX_W'(n));
      io_write_second[n] = take && io_second && (plan_q[1].spare == SPARE_IDX_W'(n));
    end

    word_d = word_q;
    plan_d = plan_q;
    live_d = live_q;
    used_d = used_q;
    if (init_i) begin
      word_d = prior_i;
      plan_d = plan_i;
      live_d = enable_i;
      used_d = '0;
    end else begin
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (row_write[n]) begin
          word_d.row[n] = '{valid: 1'b1, row: fail_i.row};
        end
        if (io_write_first[n]) begin
          word_d.io[n] = '{valid: 1'b1, bit_index: first_bit};
        end else if (io_write_second[n]) begin
          word_d.io[n] = '{valid: 1'b1, bit_index: second_bit};
        end
      end
      if (take && dies) begin
        live_d = 1'b0;
      end else if (take) begin
        plan_d = plan_q >> (STEP_W * taken);
        used_d = used_q + taken;
      end
    end
  end

  // ===========================================================================
  // Cover test of the next fail
  // ===========================================================================

  // The next fail is compared with the entries as they stand and with the
  // fields that this cycle writes. The entry writes only select between the
  // two, which keeps the comparators out of the loop. Every entry of the two
  // halves is tested, and each kept bit takes the result of its entry.
  logic [ENTRIES-1:0] same_first;
  logic [ENTRIES-1:0] same_second;
  logic [ENTRIES-1:0] entry_left;

  always_comb begin
    logic row_hit;
    logic bit_hit;
    for (int e = 0; e < ENTRIES; e++) begin
      same_first[e]  = |(first & entry_same_bit_i[e]);
      same_second[e] = |(second & entry_same_bit_i[e]);
    end

    row_hit_d = 1'b0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      row_hit = word_q.row[n].valid && (word_q.row[n].row == next_row_i);
      row_hit_d |= row_write[n] ? next_same_row_i : row_hit;
    end

    for (int e = 0; e < ENTRIES; e++) begin
      entry_left[e] = entry_valid_i[e];
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        bit_hit = word_q.io[n].valid && (word_q.io[n].bit_index == entry_index_i[e]);
        if (io_write_first[n] ? same_first[e] : io_write_second[n] ? same_second[e] : bit_hit) begin
          entry_left[e] = 1'b0;
        end
      end
    end
    for (int j = 0; j < BIRA_BITS; j++) begin
      uncovered_d[j] = |(next_from_i[j] & entry_left);
    end
    io_hit_d = !next_more_i && (uncovered_d == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q      <= '0;
      plan_q      <= '0;
      live_q      <= 1'b0;
      used_q      <= '0;
      row_hit_q   <= 1'b0;
      uncovered_q <= '0;
      io_hit_q    <= 1'b0;
    end else begin
      word_q      <= word_d;
      plan_q      <= plan_d;
      live_q      <= live_d;
      used_q      <= used_d;
      row_hit_q   <= row_hit_d;
      uncovered_q <= uncovered_d;
      io_hit_q    <= io_hit_d;
    end
  end

  assign live_o = live_q;
  assign used_o = used_q;
  assign word_o = word_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The cover test made a cycle ahead matches one made now on the entries
  logic                 row_hit_now;
  logic [BIRA_BITS-1:0] uncovered_now;
  logic                 test_ahead_ok;
  logic                 entries_kept;

  always_comb begin
    row_hit_now = 1'b0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      row_hit_now |= word_q.row[n].valid && (word_q.row[n].row == fail_i.row);
    end
    for (int j = 0; j < BIRA_BITS; j++) begin
      uncovered_now[j] = fail_i.bit_valid[j];
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (word_q.io[n].valid && (word_q.io[n].bit_index == fail_i.bit_index[j])) begin
          uncovered_now[j] = 1'b0;
        end
      end
    end

    test_ahead_ok = (row_hit_q == row_hit_now) && (uncovered_q == uncovered_now) &&
        (io_hit_q == (!fail_i.more && (uncovered_now == '0)));

    // An entry once valid is never written again before the next memory
    entries_kept = 1'b1;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      entries_kept &= !word_q.row[n].valid || (word_d.row[n] == word_q.row[n]);
      entries_kept &= !word_q.io[n].valid || (word_d.io[n] == word_q.io[n]);
    end
  end

  `LHS_ASSERT_I(a_cover_test, !fail_valid_i || test_ahead_ok, clk_i, rst_ni)
  `LHS_ASSERT_I(a_entries_kept, init_i || entries_kept, clk_i, rst_ni)
  `LHS_ASSERT_I(a_used_max, used_q <= BIRA_USED_W'(BIRA_LETTERS), clk_i, rst_ni)
  `LHS_ASSERT_I(a_dead_stays, $past(live_q || init_i) || !live_q, clk_i, rst_ni)

endmodule

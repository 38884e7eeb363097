// =============================================================================
// lhs_bira.sv
// Repair analysis by exhaustive spare ordering
// =============================================================================

`include "lhs_assert.svh"

module lhs_bira
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Memory under analysis, held from init_i until the next
  input logic                            init_i,
  input lhs_repair_t                     prior_i,
  input logic        [SPARE_COUNT_W-1:0] spare_rows_i,
  input logic        [SPARE_COUNT_W-1:0] spare_ios_i,
  input logic        [ SPARE_MASK_W-1:0] bad_i,

  // Fails of the pass, at most one per cycle
  input logic                  fail_valid_i,
  input logic [MEM_ADDR_W-1:0] fail_row_i,
  input logic [MEM_DATA_W-1:0] fail_bits_i,

  // Result
  output logic        idle_o,
  output logic        found_o,
  output lhs_repair_t word_o
);

  // ===========================================================================
  // Constant tables
  // ===========================================================================

  // Indexed by free rows and free IOs, then by analyzer. Counts above two
  // never occur and read as zero.
  localparam int unsigned FREE_CASES = 1 << SPARE_COUNT_W;

  typedef bira_step_t [BIRA_LETTERS-1:0] sequence_t;
  typedef sequence_t [FREE_CASES-1:0][FREE_CASES-1:0][BIRA_ANALYZERS-1:0] sequence_table_t;
  typedef logic [FREE_CASES-1:0][FREE_CASES-1:0][BIRA_ANALYZERS-1:0] exist_table_t;

  // Sequences of r row letters and s IO letters in lexicographic order, row
  // first. Code m has bit 1 for an IO letter, the first letter in its top
  // bit, so counting m up gives that order. The spare field holds the
  // letter's rank among the letters of its kind, mapped to a spare later.
  function automatic sequence_table_t sequence_table();
    sequence_table_t table_v;
    int unsigned     length;
    int unsigned     ones;
    int unsigned     index;
    int unsigned     rows;
    int unsigned     ios;
    table_v = '0;
    for (int unsigned r = 0; r <= MEM_SPARES_MAX; r++) begin
      for (int unsigned s = 0; s <= MEM_SPARES_MAX; s++) begin
        length = r + s;
        index  = 0;
        for (int unsigned m = 0; m < (1 << length); m++) begin
          ones = 0;
          for (int unsigned p = 0; p < length; p++) begin
            ones += (m >> p) & 1;
          end
          if (ones == s) begin
            rows = 0;
            ios  = 0;
            for (int unsigned p = 0; p < length; p++) begin
              if (((m >> (length - 1 - p)) & 1) != 0) begin
                table_v[r][s][index][p].letter = LETTER_IO;
                table_v[r][s][index][p].spare  = SPARE_IDX_W'(ios);
                ios++;
              end else begin
                table_v[r][s][index][p].letter = LETTER_ROW;
                table_v[r][s][index][p].spare  = SPARE_IDX_W'(rows);
                rows++;
              end
            end
            index++;
          end
        end
      end
    end
    return table_v;
  endfunction

  // Analyzers that exist for each count of free spares: C(r + s, r)
  function automatic exist_table_t exist_table();
    exist_table_t table_v;
    int unsigned  count;
    table_v = '0;
    for (int unsigned r = 0; r <= MEM_SPARES_MAX; r++) begin
      for (int unsigned s = 0; s <= MEM_SPARES_MAX; s++) begin
        count = 1;
        for (int unsigned k = 1; k <= s; k++) begin
          count = count * (r + k) / k;
        end
        for (int unsigned a = 0; a < count; a++) begin
          table_v[r][s][a] = 1'b1;
        end
      end
    end
    return table_v;
  endfunction

  localparam sequence_table_t SEQUENCES = sequence_table();
  localparam exist_table_t EXISTS = exist_table();

  // ===========================================================================
  // Free spares and plans
  // ===========================================================================

  logic      [MEM_SPARES_MAX-1:0]                  free_row;
  logic      [MEM_SPARES_MAX-1:0]                  free_io;
  logic      [ SPARE_COUNT_W-1:0]                  free_rows;
  logic      [ SPARE_COUNT_W-1:0]                  free_ios;
  logic      [MEM_SPARES_MAX-1:0][SPARE_IDX_W-1:0] row_of_rank;
  logic      [MEM_SPARES_MAX-1:0][SPARE_IDX_W-1:0] io_of_rank;
  sequence_t [BIRA_ANALYZERS-1:0]                  plan;
  logic      [BIRA_ANALYZERS-1:0]                  enable;

  always_comb begin
    free_rows = '0;
    free_ios  = '0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      free_row[n] = (SPARE_COUNT_W'(n) < spare_rows_i) && !prior_i.row[n].valid && !bad_i[n];
      free_io[n]  = (SPARE_COUNT_W'(n) < spare_ios_i) && !prior_i.io[n].valid &&
          !bad_i[MEM_SPARES_MAX+n];
      free_rows = free_rows + SPARE_COUNT_W'(free_row[n]);
      free_ios = free_ios + SPARE_COUNT_W'(free_io[n]);
    end

    // Free spares are taken in increasing index
    row_of_rank[0] = free_row[0] ? SPARE_IDX_W'(0) : SPARE_IDX_W'(1);
    row_of_rank[1] = SPARE_IDX_W'(1);
    io_of_rank[0]  = free_io[0] ? SPARE_IDX_W'(0) : SPARE_IDX_W'(1);
    io_of_rank[1]  = SPARE_IDX_W'(1);

    for (int a = 0; a < BIRA_ANALYZERS; a++) begin
      plan[a]   = SEQUENCES[free_rows][free_ios][a];
      enable[a] = EXISTS[free_rows][free_ios][a];
      for (int p = 0; p < BIRA_LETTERS; p++) begin
        if (plan[a][p].letter == LETTER_ROW) begin
          plan[a][p].spare = row_of_rank[plan[a][p].spare];
        end else if (plan[a][p].letter == LETTER_IO) begin
          plan[a][p].spare = io_of_rank[plan[a][p].spare];
        end
      end
    end
  end

  // ===========================================================================
  // Reduction
  // ===========================================================================

  // Lowest failing bits of a group of data bits, merged pairwise. The low
  // group's bits come first, then the high group's, so the kept bits stay in
  // increasing order. Each half of the word is reduced in the cycle of the
  // fail and the halves are merged in the next, which keeps a fail within
  // four cycles of the result.
  localparam int unsigned HALF_W = MEM_DATA_W / 2;
  localparam int unsigned HALF_LEVELS = $clog2(HALF_W);

  typedef struct packed {
    logic [BIRA_BITS-1:0]                valid;
    logic [BIRA_BITS-1:0][MEM_BIT_W-1:0] index;
    logic                                more;
  } kept_t;

  // holds[m]: the low group keeps exactly m bits. The valid bits of a group
  // always run from entry 0, so exactly one is set.
  function automatic logic [BIRA_BITS:0] holds_of(input logic [BIRA_BITS-1:0] valid);
    logic [BIRA_BITS:0] holds;
    holds[0]         = !valid[0];
    holds[BIRA_BITS] = valid[BIRA_BITS-1];
    for (int m = 1; m < BIRA_BITS; m++) begin
      holds[m] = valid[m-1] && !valid[m];
    end
    return holds;
  endfunction

  // Entry k of the merged group is the low group's own, or entry k - m of
  // the high group when the low group keeps m bits. The selects are one-hot,
  // so the data is merged by AND-OR rather than by a priority chain.
  function automatic kept_t merge(input kept_t low, input kept_t high);
    kept_t               merged;
    logic  [BIRA_BITS:0] holds;
    holds       = holds_of(low.valid);
    merged      = '0;
    merged.more = low.more || high.more;
    for (int m = 1; m <= BIRA_BITS; m++) begin
      merged.more = merged.more || (holds[m] && high.valid[BIRA_BITS-m]);
    end
    for (int k = 0; k < BIRA_BITS; k++) begin
      merged.valid[k] = low.valid[k];
      merged.index[k] = low.valid[k] ? low.index[k] : '0;
      for (int m = 0; m <= k; m++) begin
        merged.valid[k] |= holds[m] && high.valid[k-m];
        merged.index[k] |= holds[m] ? high.index[k-m] : '0;
      end
    end
    return merged;
  endfunction

  function automatic kept_t reduce_half(input logic [HALF_W-1:0] bits, input logic upper);
    kept_t [HALF_W-1:0] node;
    for (int b = 0; b < HALF_W; b++) begin
      node[b]          = '0;
      node[b].valid[0] = bits[b];
      node[b].index[0] = {upper, (MEM_BIT_W - 1)'(b)};
    end
    for (int level = 0; level < HALF_LEVELS; level++) begin
      for (int n = 0; n < (HALF_W >> (level + 1)); n++) begin
        node[n] = merge(node[2*n], node[2*n+1]);
      end
    end
    return node[0];
  endfunction

  logic                   half_valid_q;
  logic  [MEM_ADDR_W-1:0] half_row_q;
  kept_t [           1:0] half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_valid_q <= 1'b0;
      half_row_q   <= '0;
      half_q       <= '0;
    end else begin
      half_valid_q <= fail_valid_i && !init_i;
      if (fail_valid_i) begin
        half_row_q <= fail_row_i;
        half_q[0]  <= reduce_half(fail_bits_i[HALF_W-1:0], 1'b0);
        half_q[1]  <= reduce_half(fail_bits_i[MEM_DATA_W-1:HALF_W], 1'b1);
      end
    end
  end

  bira_fail_t next;
  kept_t      kept;

  assign kept           = merge(half_q[0], half_q[1]);
  assign next.row       = half_row_q;
  assign next.bit_valid = kept.valid;
  assign next.bit_index = kept.index;
  assign next.more      = kept.more;

  // ===========================================================================
  // Cover test stage
  // ===========================================================================

  // Each analyzer tests the reduced fail against its entries here, and
  // decides on it in the next cycle. The fields of the fail under decision
  // that the decision may write are compared with this one once for all.
  // The bits are compared as they stand in half_q, ahead of the merge, and
  // each kept bit then selects the results of its entry. This keeps the
  // merge out of the comparators' path.
  localparam int unsigned ENTRIES = 2 * BIRA_BITS;

  logic                                      test_valid_q;
  bira_fail_t                                test_q;
  logic                                      next_same_row;
  logic       [  ENTRIES-1:0]                entry_valid;
  logic       [  ENTRIES-1:0][MEM_BIT_W-1:0] entry_index;
  logic       [  ENTRIES-1:0][BIRA_BITS-1:0] entry_same_bit;
  logic       [BIRA_BITS-1:0][  ENTRIES-1:0] next_from;

  always_comb begin
    logic [BIRA_BITS:0] holds;
    next_same_row = (next.row == test_q.row);
    for (int e = 0; e < ENTRIES; e++) begin
      entry_valid[e] = half_q[e/BIRA_BITS].valid[e%BIRA_BITS];
      entry_index[e] = half_q[e/BIRA_BITS].index[e%BIRA_BITS];
      for (int k = 0; k < BIRA_BITS; k++) begin
        entry_same_bit[e][k] = (entry_index[e] == test_q.bit_index[k]);
      end
    end

    // Kept bit j is entry j of the low half, or entry j - m of the high half
    // when the low half keeps m bits
    holds     = holds_of(half_q[0].valid);
    next_from = '0;
    for (int j = 0; j < BIRA_BITS; j++) begin
      next_from[j][j] = half_q[0].valid[j];
      for (int i = 0; i <= j; i++) begin
        next_from[j][BIRA_BITS+i] = holds[j-i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= 1'b0;
      test_q       <= '0;
    end else begin
      test_valid_q <= half_valid_q && !init_i;
      if (half_valid_q) begin
        test_q <= next;
      end
    end
  end

  // ===========================================================================
  // Analyzers
  // ===========================================================================

  logic        [BIRA_ANALYZERS-1:0]                  live;
  logic        [BIRA_ANALYZERS-1:0][BIRA_USED_W-1:0] used;
  lhs_repair_t [BIRA_ANALYZERS-1:0]                  word;

  for (genvar a = 0; a < BIRA_ANALYZERS; a++) begin : g_analyzer
    lhs_bira_analyzer u_analyzer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_i          (init_i),
      .enable_i        (enable[a]),
      .prior_i         (prior_i),
      .plan_i          (plan[a]),
      .fail_valid_i    (test_valid_q),
      .fail_i          (test_q),
      .next_row_i      (next.row),
      .next_more_i     (next.more),
      .next_same_row_i (next_same_row),
      .entry_valid_i   (entry_valid),
      .entry_index_i   (entry_index),
      .entry_same_bit_i(entry_same_bit),
      .next_from_i     (next_from),
      .live_o          (live[a]),
      .used_o          (used[a]),
      .word_o          (word[a])
    );
  end

  logic done_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= test_valid_q && !init_i;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  // The live analyzer with the fewest spares wins, the lowest index on a tie
  logic        [BIRA_ANALYZERS-1:0] wins;
  logic                             found_d;
  logic                             found_q;
  lhs_repair_t                      word_d;
  lhs_repair_t                      word_q;

  always_comb begin
    word_d = '0;
    for (int a = 0; a < BIRA_ANALYZERS; a++) begin
      wins[a] = live[a];
      for (int b = 0; b < BIRA_ANALYZERS; b++) begin
        if (b < a && live[b] && used[b] <= used[a]) begin
          wins[a] = 1'b0;
        end
        if (b > a && live[b] && used[b] < used[a]) begin
          wins[a] = 1'b0;
        end
      end
      word_d = word_d | (wins[a] ? word[a] : '0);
    end
    found_d = |live;
    if (!found_d) begin
      word_d = prior_i;
    end
  end

  // The analyzers take the new memory at the same edge, so the result of no
  // fail is loaded here directly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= 1'b0;
      word_q  <= '0;
    end else if (init_i) begin
      found_q <= 1'b1;
      word_q  <= prior_i;
    end else begin
      found_q <= found_d;
      word_q  <= word_d;
    end
  end

  assign idle_o  = !(half_valid_q || test_valid_q || done_valid_q);
  assign found_o = found_q;
  assign word_o  = word_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic next_from_one_hot;

  always_comb begin
    next_from_one_hot = 1'b1;
    for (int j = 0; j < BIRA_BITS; j++) begin
      next_from_one_hot &= (next_from[j] != '0) &&
          ((next_from[j] & (next_from[j] - ENTRIES'(1))) == '0);
    end
  end

  `LHS_ASSERT_I(a_fail_bits, !fail_valid_i || (fail_bits_i != '0), clk_i, rst_ni)
  `LHS_ASSERT_I(a_fail_not_at_init, !(fail_valid_i && init_i), clk_i, rst_ni)
  `LHS_ASSERT_I(a_next_from_one_hot, next_from_one_hot, clk_i, rst_ni)
  `LHS_ASSERT_I(a_one_winner, ((wins & (wins - 1'b1)) == '0) && ((|wins) == found_d), clk_i, rst_ni)
  `LHS_ASSERT_I(a_idle_after_init, !$past(init_i) || idle_o, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN(a_idle_known, idle_o, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN_IF(a_word_known, {found_o, word_o}, idle_o, clk_i, rst_ni)

endmodule

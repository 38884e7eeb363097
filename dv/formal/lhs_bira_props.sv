// =============================================================================
// lhs_bira_props.sv
// Repair analysis properties seen at its ports
// =============================================================================

`include "lhs_assert.svh"

module lhs_bira_props
  import lhs_pkg::*;
#(
  // Fails recorded per memory. Past this count the word is still checked
  // against the recorded fails, and the check that some allocation is found
  // stops until the next init_i.
  parameter int unsigned FAIL_MAX = 16
) (
`ifdef FORMAL
  // An allocation of the free spares, chosen by the solver
  input lhs_repair_t witness_i,
`endif
  input logic        clk_i,
  input logic        rst_ni,

  input logic                            init_i,
  input lhs_repair_t                     prior_i,
  input logic        [SPARE_COUNT_W-1:0] spare_rows_i,
  input logic        [SPARE_COUNT_W-1:0] spare_ios_i,
  input logic        [ SPARE_MASK_W-1:0] bad_i,

  input logic                  fail_valid_i,
  input logic [MEM_ADDR_W-1:0] fail_row_i,
  input logic [MEM_DATA_W-1:0] fail_bits_i,

  input logic        idle_o,
  input logic        found_o,
  input lhs_repair_t word_o
);

  localparam int unsigned COUNT_W = $clog2(FAIL_MAX + 2);
  localparam int unsigned CHOICES = FAIL_MAX + 1;

  // ===========================================================================
  // Fails since init
  // ===========================================================================

  logic                                started_q;
  logic                                rerun_q;
  logic                                took_bad;
  lhs_repair_t                         prior_q;
  logic [ COUNT_W-1:0]                 count_q;
  logic [FAIL_MAX-1:0][MEM_ADDR_W-1:0] row_q;
  logic [FAIL_MAX-1:0][MEM_DATA_W-1:0] bits_q;
  logic [         2:0]                 history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      rerun_q   <= 1'b0;
      prior_q   <= '0;
      count_q   <= '0;
      row_q     <= '0;
      bits_q    <= '0;
      history_q <= '0;
    end else begin
      history_q <= {history_q[1:0], fail_valid_i};
      prior_q   <= prior_i;
      if (init_i) begin
        started_q <= 1'b1;
        rerun_q   <= started_q && idle_o && found_o && took_bad;
        count_q   <= '0;
      end else if (fail_valid_i && (count_q <= COUNT_W'(FAIL_MAX))) begin
        count_q <= count_q + COUNT_W'(1);
        for (int k = 0; k < FAIL_MAX; k++) begin
          if (count_q == COUNT_W'(k)) begin
            row_q[k]  <= fail_row_i;
            bits_q[k] <= fail_bits_i;
          end
        end
      end
    end
  end

  logic overflow;
  assign overflow = (count_q > COUNT_W'(FAIL_MAX));

  // A rerun: the init marks bad a spare that the last memory's word took
  // beside its PRIOR (prior_q)
  always_comb begin
    took_bad = 1'b0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      took_bad |= word_o.row[n].valid && !prior_q.row[n].valid && bad_i[n];
      took_bad |= word_o.io[n].valid && !prior_q.io[n].valid && bad_i[MEM_SPARES_MAX+n];
    end
  end

  // ===========================================================================
  // Words
  // ===========================================================================

  function automatic logic [MEM_DATA_W-1:0] io_mask(input lhs_repair_t word);
    logic [MEM_DATA_W-1:0] mask;
    mask = '0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (word.io[n].valid) begin
        mask[word.io[n].bit_index] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic row_in(input lhs_repair_t word, input logic [MEM_ADDR_W-1:0] row);
    logic hit;
    hit = 1'b0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      hit |= word.row[n].valid && (word.row[n].row == row);
    end
    return hit;
  endfunction

  // Every recorded fail has its row at a row entry or every failing bit at
  // an IO entry
  function automatic logic covers_all(input lhs_repair_t word, input logic [COUNT_W-1:0] count,
                                      input logic [FAIL_MAX-1:0][MEM_ADDR_W-1:0] rows,
                                      input logic [FAIL_MAX-1:0][MEM_DATA_W-1:0] bits);
    logic covers;
    covers = 1'b1;
    for (int k = 0; k < FAIL_MAX; k++) begin
      if (COUNT_W'(k) < count) begin
        covers &= row_in(word, rows[k]) || ((bits[k] & ~io_mask(word)) == '0);
      end
    end
    return covers;
  endfunction

  // PRIOR's entries stay, and a new entry uses a free spare
  function automatic logic keeps_prior(input lhs_repair_t word, input lhs_repair_t prior);
    logic keeps;
    keeps = 1'b1;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      keeps &= !prior.row[n].valid || (word.row[n] == prior.row[n]);
      keeps &= !prior.io[n].valid || (word.io[n] == prior.io[n]);
    end
    return keeps;
  endfunction

  function automatic logic spares_legal(input lhs_repair_t word, input lhs_repair_t prior,
                                        input logic [MEM_SPARES_MAX-1:0] rows_free,
                                        input logic [MEM_SPARES_MAX-1:0] ios_free);
    logic legal;
    legal = 1'b1;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      legal &= prior.row[n].valid || !word.row[n].valid || rows_free[n];
      legal &= prior.io[n].valid || !word.io[n].valid || ios_free[n];
    end
    return legal;
  endfunction

  // Free spares are those that exist, unused by PRIOR and not bad. The
  // checks of the word are made here, so the assertions sample their results.
  logic [MEM_SPARES_MAX-1:0] free_row;
  logic [MEM_SPARES_MAX-1:0] free_io;
  logic                      word_covers;
  logic                      word_keeps;
  logic                      word_legal;
  logic                      all_new;
  logic                      moved;

  // moved: a bad spare that exists and is not PRIOR's, and a new entry in
  // the other spare of its kind
  always_comb begin
    all_new = 1'b1;
    moved   = 1'b0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      moved |= bad_i[n] && (SPARE_COUNT_W'(n) < spare_rows_i) && !prior_i.row[n].valid &&
          word_o.row[1-n].valid && !prior_i.row[1-n].valid;
      moved |= bad_i[MEM_SPARES_MAX+n] && (SPARE_COUNT_W'(n) < spare_ios_i) &&
          !prior_i.io[n].valid && word_o.io[1-n].valid && !prior_i.io[1-n].valid;
      free_row[n] = (SPARE_COUNT_W'(n) < spare_rows_i) && !prior_i.row[n].valid && !bad_i[n];
      free_io[n]  = (SPARE_COUNT_W'(n) < spare_ios_i) && !prior_i.io[n].valid &&
          !bad_i[MEM_SPARES_MAX+n];
      all_new &= word_o.row[n].valid && !prior_i.row[n].valid;
      all_new &= word_o.io[n].valid && !prior_i.io[n].valid;
    end
    word_covers = covers_all(word_o, count_q, row_q, bits_q);
    word_keeps  = keeps_prior(word_o, prior_i);
    word_legal  = spares_legal(word_o, prior_i, free_row, free_io);
  end

  // ===========================================================================
  // Exhaustive allocation
  // ===========================================================================

  // In simulation every allocation is tried: spare rows go to the rows of at
  // most two recorded fails (choice FAIL_MAX is none), and the fails left
  // over must then fit in the free IOs, beside the IOs of PRIOR. No other
  // allocation covers more. The formal proof instead takes any allocation
  // that the solver offers, which covers every allocation as well.
  function automatic logic allocation_exists(
      input logic [COUNT_W-1:0] count, input logic [FAIL_MAX-1:0][MEM_ADDR_W-1:0] rows,
      input logic [FAIL_MAX-1:0][MEM_DATA_W-1:0] bits, input lhs_repair_t prior,
      input logic [MEM_SPARES_MAX-1:0] rows_free, input logic [MEM_SPARES_MAX-1:0] ios_free);
    logic                                  exists;
    logic [   CHOICES-1:0]                 chosen;
    logic [   CHOICES-1:0][MEM_ADDR_W-1:0] choice_row;
    logic [           1:0]                 row_budget;
    logic [           1:0]                 io_budget;
    logic [           1:0]                 rows_needed;
    logic                                  row_hit;
    logic [MEM_DATA_W-1:0]                 left;
    logic [MEM_DATA_W-1:0]                 one_off;
    logic [MEM_DATA_W-1:0]                 two_off;
    logic [           1:0]                 ios_needed;
    exists     = 1'b0;
    row_budget = 2'(rows_free[0]) + 2'(rows_free[1]);
    io_budget  = 2'(ios_free[0]) + 2'(ios_free[1]);
    chosen     = '0;
    choice_row = '0;
    for (int c = 0; c < FAIL_MAX; c++) begin
      chosen[c]     = COUNT_W'(c) < count;
      choice_row[c] = rows[c];
    end
    for (int i = 0; i < CHOICES; i++) begin
      for (int j = i; j < CHOICES; j++) begin
        if ((i == FAIL_MAX || chosen[i]) && (j == FAIL_MAX || chosen[j])) begin
          rows_needed = 2'(chosen[i]);
          if (chosen[j] && (!chosen[i] || (choice_row[j] != choice_row[i]))) begin
            rows_needed = rows_needed + 2'd1;
          end
          left = '0;
          for (int k = 0; k < FAIL_MAX; k++) begin
            row_hit = row_in(prior, rows[k]) || (chosen[i] && rows[k] == choice_row[i]) ||
                (chosen[j] && rows[k] == choice_row[j]);
            if (COUNT_W'(k) < count && !row_hit) begin
              left |= bits[k];
            end
          end
          left &= ~io_mask(prior);
          one_off = left & (left - MEM_DATA_W'(1));
          two_off = one_off & (one_off - MEM_DATA_W'(1));
          ios_needed = (left == '0) ? 2'd0 : (one_off == '0) ? 2'd1 : (two_off == '0) ? 2'd2 : 2'd3;
          exists |= (rows_needed <= row_budget) && (ios_needed <= io_budget);
        end
      end
    end
    return exists;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The cycle of init_i carries the next memory's inputs, so it is not checked
  logic checked;
  assign checked = started_q && idle_o && !init_i;

  // The word covers every fail, keeps PRIOR and uses free spares only
  `LHS_ASSERT_I(a_covers, !(checked && found_o) || word_covers, clk_i, rst_ni)
  `LHS_ASSERT_I(a_keeps_prior, !checked || word_keeps, clk_i, rst_ni)
  `LHS_ASSERT_I(a_free_spares, !checked || word_legal, clk_i, rst_ni)
  `LHS_ASSERT_I(a_prior_if_none, !checked || found_o || (word_o == prior_i), clk_i, rst_ni)

  // A word is found whenever some allocation exists (MBS-12). The search runs
  // only where the word is missing.
`ifdef FORMAL
  logic witness_keeps;
  logic witness_legal;
  logic witness_covers;
  assign witness_keeps  = keeps_prior(witness_i, prior_i);
  assign witness_legal  = spares_legal(witness_i, prior_i, free_row, free_io);
  assign witness_covers = covers_all(witness_i, count_q, row_q, bits_q);
  `LHS_ASSERT_I(
      a_found,
      !checked || found_o || overflow || !(witness_keeps && witness_legal && witness_covers),
      clk_i, rst_ni)

  // The bound is reached: a word is checked after FAIL_MAX fails
  `LHS_COVER_I(c_bound, checked && (count_q == COUNT_W'(FAIL_MAX)), clk_i, rst_ni)
`else
  `LHS_ASSERT_I(a_found, !checked || found_o || overflow || !allocation_exists(
                count_q, row_q, bits_q, prior_i, free_row, free_io), clk_i, rst_ni)
`endif

  // Busy from the cycle after a fail, idle within four cycles (MBS-25)
  `LHS_ASSERT_I(a_busy_after_fail, !history_q[0] || !idle_o, clk_i, rst_ni)
  `LHS_ASSERT_I(a_idle_bound, (|history_q) || idle_o, clk_i, rst_ni)

  // Cases to reach
  `LHS_COVER_I(c_all_spares, checked && found_o && all_new, clk_i, rst_ni)
  `LHS_COVER_I(c_unrepairable, checked && !found_o, clk_i, rst_ni)
  `LHS_COVER_I(c_rerun_bad_spare, checked && found_o && rerun_q && moved, clk_i, rst_ni)

endmodule

// =============================================================================
// fv_lhs_bira.sv
// Formal harness for the repair analysis
// =============================================================================

// Any sequence of up to FAIL_MAX fails per memory, in any cycles, with inits
// (and so reruns with other bad spares) at any time. Rows and failing bits
// come from small sets, so that fails and PRIOR's entries collide. By
// default these are four rows at both ends of the row range, and six bits at
// both ends of each half of the word, enough for a fail with more than four
// failing bits. With HAMMING set the rows are 0, every row with one bit set
// and all ones, and the bits are 0, 1, 2, 4, 8, 16, 32, 33, 34, 40, 48 and
// 63. Each value then differs from another in one bit only, so a compare
// that drops any address or bit index bit is seen. The properties are those
// of lhs_bira_props.

module fv_lhs_bira
  import lhs_pkg::*;
#(
  parameter int unsigned                  FAIL_MAX = 6,
  // Rows are the lowest and the highest 2^ROW_BITS
  parameter int unsigned                  ROW_BITS = 1,
  // Failing bits and PRIOR's IOs: 0, 1, 31, 32, 62 and 63
  parameter logic        [MEM_DATA_W-1:0] BIT_SET  = 64'hC000_0001_8000_0003,
  parameter bit                           HAMMING  = 1'b0
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic                            init,
  input lhs_repair_t                     prior,
  input logic        [SPARE_COUNT_W-1:0] spare_rows,
  input logic        [SPARE_COUNT_W-1:0] spare_ios,
  input logic        [ SPARE_MASK_W-1:0] bad,
  input logic                            fail_valid,
  input logic        [   MEM_ADDR_W-1:0] fail_row,
  input logic        [   MEM_DATA_W-1:0] fail_bits,
  input lhs_repair_t                     witness
);

  logic        idle;
  logic        found;
  lhs_repair_t word;

  lhs_bira u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .init_i      (init),
    .prior_i     (prior),
    .spare_rows_i(spare_rows),
    .spare_ios_i (spare_ios),
    .bad_i       (bad),
    .fail_valid_i(fail_valid),
    .fail_row_i  (fail_row),
    .fail_bits_i (fail_bits),
    .idle_o      (idle),
    .found_o     (found),
    .word_o      (word)
  );

  lhs_bira_props #(
    .FAIL_MAX(FAIL_MAX)
  ) u_props (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .init_i      (init),
    .prior_i     (prior),
    .spare_rows_i(spare_rows),
    .spare_ios_i (spare_ios),
    .bad_i       (bad),
    .fail_valid_i(fail_valid),
    .fail_row_i  (fail_row),
    .fail_bits_i (fail_bits),
    .idle_o      (idle),
    .found_o     (found),
    .word_o      (word),
    .witness_i   (witness)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  localparam int unsigned COUNT_W = $clog2(FAIL_MAX + 1);
  localparam logic [MEM_DATA_W-1:0] BITS = HAMMING ? 64'h8001_0107_0001_0117 : BIT_SET;

  function automatic logic in_row_set(input logic [MEM_ADDR_W-1:0] row);
    if (HAMMING) begin
      return ((row & (row - MEM_ADDR_W'(1))) == '0) || (row == '1);
    end
    return (row[MEM_ADDR_W-1:ROW_BITS] == '0) || (row[MEM_ADDR_W-1:ROW_BITS] == '1);
  endfunction

  function automatic logic in_bit_set(input logic [MEM_BIT_W-1:0] index);
    return BITS[index];
  endfunction

  typedef struct packed {
    lhs_repair_t              prior;
    logic [SPARE_COUNT_W-1:0] spare_rows;
    logic [SPARE_COUNT_W-1:0] spare_ios;
    logic [SPARE_MASK_W-1:0]  bad;
  } memory_t;

  logic                  first_q = 1'b1;
  logic                  started_q = 1'b0;
  logic    [COUNT_W-1:0] count_q = '0;
  memory_t               memory_q = '0;
  memory_t               memory;

  assign memory = '{prior: prior, spare_rows: spare_rows, spare_ios: spare_ios, bad: bad};

  always @(posedge clk) begin
    first_q  <= 1'b0;
    memory_q <= memory;
    if (init) begin
      started_q <= 1'b1;
      count_q   <= '0;
    end else if (fail_valid) begin
      count_q <= count_q + COUNT_W'(1);
    end

    // Reset in the first cycle only
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end

    // The memory's fields are held from its init until the next, and pass
    // the descriptor check: at most two spares of each kind, PRIOR only on
    // spares that exist
    assume (init || !started_q || (memory == memory_q));
    assume (spare_rows <= SPARE_COUNT_W'(MEM_SPARES_MAX));
    assume (spare_ios <= SPARE_COUNT_W'(MEM_SPARES_MAX));
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      assume (!prior.row[n].valid || (SPARE_COUNT_W'(n) < spare_rows));
      assume (!prior.io[n].valid || (SPARE_COUNT_W'(n) < spare_ios));
      assume (in_row_set(prior.row[n].row));
      assume (in_bit_set(prior.io[n].bit_index));
    end

    // Fails after the first init, never with an init, never without a bit,
    // at most FAIL_MAX per memory
    assume (!fail_valid || (started_q && !init && (fail_bits != '0)));
    assume (!fail_valid || (count_q < COUNT_W'(FAIL_MAX)));
    assume (in_row_set(fail_row));
    assume ((fail_bits & ~BITS) == '0);
  end

endmodule

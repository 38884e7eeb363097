// =============================================================================
// lhs_mbist_cmp.sv
// Read compare pipeline of the memory BIST
// =============================================================================

`include "lhs_assert.svh"

module lhs_mbist_cmp
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Memory under test, stable during a pass
  input logic [     MEM_LAT_W-1:0] latency_i,
  input logic [MEM_COL_LOG2_W-1:0] col_mux_log2_i,
  input logic [    MEM_DATA_W-1:0] width_mask_i,
  input logic                      flush_i,

  // Read in the port registers, with its expected data and origin
  input logic                             rd_i,
  input logic                             rd_flip_i,
  input logic                             rd_alt_i,
  input logic        [    MEM_ADDR_W-1:0] rd_addr_i,
  input logic        [   MARCH_IDX_W-1:0] rd_elem_i,
  input logic        [MARCH_OP_IDX_W-1:0] rd_op_i,
  input background_e                      rd_bg_i,

  input logic [MEM_DATA_W-1:0] mem_rdata_i,

  // A read is on its way to the compare
  output logic busy_o,

  // Failing read, one cycle
  output logic                             fail_o,
  output logic        [    MEM_ADDR_W-1:0] fail_addr_o,
  output logic        [    MEM_ADDR_W-1:0] fail_row_o,
  output logic        [    MEM_DATA_W-1:0] fail_bits_o,
  output logic        [   MARCH_IDX_W-1:0] fail_elem_o,
  output logic        [MARCH_OP_IDX_W-1:0] fail_op_o,
  output background_e                      fail_bg_o
);

  localparam logic [MEM_DATA_W-1:0] ODD_BITS = {(MEM_DATA_W / 2) {2'b10}};

  // ===========================================================================
  // Latency line
  // ===========================================================================

  // One stage more than the longest latency, for the input register
  localparam int unsigned LINE_LEN = MEM_LAT_MAX + 1;

  // Latency 1 to 4, out-of-range values clamped
  logic [MEM_LAT_W-1:0] tap;
  logic [   LINE_LEN:1] enter;

  assign tap = (latency_i == '0) ? MEM_LAT_W'(1)
             : (latency_i > MEM_LAT_W'(MEM_LAT_MAX)) ? MEM_LAT_W'(MEM_LAT_MAX) : latency_i;

  always_comb begin
    for (int k = 1; k <= LINE_LEN; k++) begin
      enter[k] = (k == int'(tap) + 1);
    end
  end

  // A read enters the line one stage above its latency and moves down one
  // stage a cycle. It passes stage 2 as its data reaches the port and stage 1
  // as the data sits in the input register, so the compare reads a fixed
  // stage. The latency must not change while reads are in the line.
  logic        [LINE_LEN:1]                     line_valid_q;
  logic        [LINE_LEN:1]                     line_flip_q;
  logic        [LINE_LEN:1]                     line_alt_q;
  logic        [LINE_LEN:1][    MEM_ADDR_W-1:0] line_addr_q;
  logic        [LINE_LEN:1][   MARCH_IDX_W-1:0] line_elem_q;
  logic        [LINE_LEN:1][MARCH_OP_IDX_W-1:0] line_op_q;
  background_e [LINE_LEN:1]                     line_bg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_flip_q  <= '0;
      line_alt_q   <= '0;
      line_addr_q  <= '0;
      line_elem_q  <= '0;
      line_op_q    <= '0;
      line_bg_q    <= {LINE_LEN{BG_SOLID}};
    end else begin
      for (int k = 1; k < LINE_LEN; k++) begin
        if (enter[k]) begin
          line_valid_q[k] <= rd_i && !flush_i;
          line_flip_q[k]  <= rd_flip_i;
          line_alt_q[k]   <= rd_alt_i;
          line_addr_q[k]  <= rd_addr_i;
          line_elem_q[k]  <= rd_elem_i;
          line_op_q[k]    <= rd_op_i;
          line_bg_q[k]    <= rd_bg_i;
        end else begin
          line_valid_q[k] <= line_valid_q[k+1] && !flush_i;
          line_flip_q[k]  <= line_flip_q[k+1];
          line_alt_q[k]   <= line_alt_q[k+1];
          line_addr_q[k]  <= line_addr_q[k+1];
          line_elem_q[k]  <= line_elem_q[k+1];
          line_op_q[k]    <= line_op_q[k+1];
          line_bg_q[k]    <= line_bg_q[k+1];
        end
      end
      line_valid_q[LINE_LEN] <= enter[LINE_LEN] && rd_i && !flush_i;
      line_flip_q[LINE_LEN]  <= rd_flip_i;
      line_alt_q[LINE_LEN]   <= rd_alt_i;
      line_addr_q[LINE_LEN]  <= rd_addr_i;
      line_elem_q[LINE_LEN]  <= rd_elem_i;
      line_op_q[LINE_LEN]    <= rd_op_i;
      line_bg_q[LINE_LEN]    <= rd_bg_i;
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================

  // Read data is taken only in the cycle that a read's data is at the port
  logic [MEM_DATA_W-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (line_valid_q[2]) begin
      rdata_q <= mem_rdata_i;
    end
  end

  // ===========================================================================
  // Compare
  // ===========================================================================

  logic                  arrive;
  logic [MEM_DATA_W-1:0] expected;
  logic [MEM_DATA_W-1:0] diff;

  assign arrive   = line_valid_q[1];
  assign expected = {MEM_DATA_W{line_flip_q[1]}} ^ ({MEM_DATA_W{line_alt_q[1]}} & ODD_BITS);
  assign diff     = (rdata_q ^ expected) & width_mask_i;

  logic                             fail_q;
  logic        [    MEM_ADDR_W-1:0] addr_q;
  logic        [    MEM_ADDR_W-1:0] row_q;
  logic        [    MEM_DATA_W-1:0] bits_q;
  logic        [   MARCH_IDX_W-1:0] elem_q;
  logic        [MARCH_OP_IDX_W-1:0] op_q;
  background_e                      bg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
      addr_q <= '0;
      row_q  <= '0;
      bits_q <= '0;
      elem_q <= '0;
      op_q   <= '0;
      bg_q   <= BG_SOLID;
    end else begin
      fail_q <= arrive && (|diff) && !flush_i;
      if (arrive) begin
        addr_q <= line_addr_q[1];
        row_q  <= line_addr_q[1] >> col_mux_log2_i;
        bits_q <= diff;
        elem_q <= line_elem_q[1];
        op_q   <= line_op_q[1];
        bg_q   <= line_bg_q[1];
      end
    end
  end

  assign busy_o      = |line_valid_q;

  assign fail_o      = fail_q;
  assign fail_addr_o = addr_q;
  assign fail_row_o  = row_q;
  assign fail_bits_o = bits_q;
  assign fail_elem_o = elem_q;
  assign fail_op_o   = op_q;
  assign fail_bg_o   = bg_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_fail_has_bits, !fail_q || (bits_q != '0), clk_i, rst_ni)
  `LHS_ASSERT_I(a_fail_in_width, !fail_q || ((bits_q & ~width_mask_i) == '0), clk_i, rst_ni)
  `LHS_ASSERT_I(a_tap_range, (tap >= MEM_LAT_W'(1)) && (tap <= MEM_LAT_W'(MEM_LAT_MAX)), clk_i,
                rst_ni)
  `LHS_ASSERT(a_latency_held, (|line_valid_q) |-> $stable(latency_i), clk_i, rst_ni)
  `LHS_ASSERT(a_read_reaches_compare, rd_i && !flush_i |-> ##[2:LINE_LEN] arrive || flush_i, clk_i,
              rst_ni)
  `LHS_ASSERT_I(a_no_entry_at_compare, !enter[1], clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_eng_flush.sv
// Scan chain integrity flush check
// =============================================================================

`include "lhs_assert.svh"

module lhs_eng_flush
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Flush block from the sequencer
  input logic                   start_i,
  input logic                   active_i,
  input logic                   take_i,
  input logic [CHAIN_LEN_W-1:0] shift_i,
  input logic [CHAIN_LEN_W-1:0] chain_len_i,

  // Partition scan ports
  input logic [NUM_GROUPS-1:0] shift_en_i,
  input logic [NUM_CHAINS-1:0] chain_out_i,

  // Chain input value and result
  output logic       flush_bit_o,
  output logic       pass_o,
  output logic [7:0] chain_o
);

  // ===========================================================================
  // Compare
  // ===========================================================================

  // Period k shifts in bit 1 of k (0011 repeated); periods L to L + 3 see
  // the first four bits come out.
  logic                        flush_bit_q;
  logic                        check_q;
  logic                        expect_q;
  logic                        in_check_q;
  logic                        check_bit_q;
  logic [ NUM_CHAINS-1:0]      fail_vec_q;
  logic [ NUM_GROUPS-1:0]      group_fail_q;
  logic [ NUM_GROUPS-1:0][3:0] group_first_q;
  logic                        flush_pass_q;
  logic [            7:0]      flush_chain_q;
  logic [CHAIN_LEN_W-1:0]      check_index;

  assign check_index = shift_i - chain_len_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_bit_q <= 1'b0;
      check_q     <= 1'b0;
      expect_q    <= 1'b0;
      in_check_q  <= 1'b0;
      check_bit_q <= 1'b0;
      fail_vec_q  <= '0;
    end else begin
      in_check_q  <= (shift_i >= chain_len_i);
      check_bit_q <= check_index[1];

      if (start_i) begin
        flush_bit_q <= 1'b0;
        check_q     <= 1'b0;
        fail_vec_q  <= '0;
      end else if (take_i && active_i) begin
        flush_bit_q <= shift_i[1];
        check_q     <= in_check_q;
        expect_q    <= check_bit_q;
      end else if (!active_i) begin
        check_q <= 1'b0;
      end

      // Each group is compared on the edge where it shifts
      if (check_q) begin
        for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
          if (shift_en_i[c/CHAINS_PER_GRP] && (chain_out_i[c] != expect_q)) begin
            fail_vec_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Lowest failing chain, two registered stages
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_fail_q  <= '0;
      group_first_q <= '0;
      flush_pass_q  <= 1'b1;
      flush_chain_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_fail_q[g]  <= |fail_vec_q[g*CHAINS_PER_GRP+:CHAINS_PER_GRP];
        group_first_q[g] <= '0;
        for (int i = CHAINS_PER_GRP - 1; i >= 0; i--) begin
          if (fail_vec_q[g*CHAINS_PER_GRP+i]) begin
            group_first_q[g] <= 4'(i);
          end
        end
      end
      flush_pass_q  <= (group_fail_q == '0);
      flush_chain_q <= '0;
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (group_fail_q[g]) begin
          flush_chain_q <= {4'(g), group_first_q[g]};
        end
      end
    end
  end

  assign flush_bit_o = flush_bit_q;
  assign pass_o      = flush_pass_q;
  assign chain_o     = flush_chain_q;

  // Only bit 1 of the distance into the check periods selects the expected bit
  logic unused_index;

  assign unused_index = ^{check_index[CHAIN_LEN_W-1:2], check_index[0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_check_in_flush, check_q |-> active_i || $past(active_i), clk_i, rst_ni)
  `LHS_ASSERT(a_pass_matches, flush_pass_q |-> flush_chain_q == '0, clk_i, rst_ni)

endmodule

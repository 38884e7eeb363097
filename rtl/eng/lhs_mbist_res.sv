// =============================================================================
// lhs_mbist_res.sv
// Memory result sender under credit
// =============================================================================

`include "lhs_assert.svh"

module lhs_mbist_res
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                   load_i,
  input logic [MEM_COUNT_W-1:0] results_i,

  // Result credit
  input logic                    credit_i,
  input logic [MEM_CREDIT_W-1:0] credit_count_i,

  // Seed memory reads, data in the cycle after the grant
  output logic                   rd_req_o,
  output logic [SEED_ADDR_W-1:0] rd_addr_o,
  input  logic                   rd_gnt_i,
  input  logic [     SEED_W-1:0] rd_data_i,

  // MEM_RESULT words
  output logic                 res_valid_o,
  output logic [PAYLOAD_W-1:0] res_data_o,
  input  logic                 res_ready_i,
  output logic                 res_pending_o
);

  logic [  MEM_COUNT_W-1:0] index_q;
  logic [RESULT_WORD_W-1:0] word_q;
  logic [ MEM_CREDIT_W-1:0] credit_q;
  logic                     pending_q;
  logic                     valid_q;
  logic [       SEED_W-1:0] data_q;

  logic                     queued;
  logic                     taken;
  logic                     spend;
  logic [   MEM_CREDIT_W:0] credit_sum;
  logic [   MEM_CREDIT_W:0] credit_d;

  assign queued = (index_q != results_i);
  assign rd_req_o = queued && !valid_q && !pending_q && ((word_q != '0) || (credit_q != '0));
  assign rd_addr_o = SEED_ADDR_W'(MEM_RESULT_BASE) + SEED_ADDR_W'({index_q[MEM_IDX_W-1:0], word_q});
  assign taken = valid_q && res_ready_i;

  // The credit is spent when word 0 is read rather than when it is taken, to
  // keep the link's up arbitration off the credit sum. No other word 0 is
  // read before the take, so every read sees the same credit.
  assign spend = pending_q && (word_q == '0);

  // Credit, saturating at the top
  assign credit_sum = {1'b0, credit_q} + (credit_i ? {1'b0, credit_count_i} : '0);
  assign credit_d = credit_sum - (spend ? (MEM_CREDIT_W + 1)'(1) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q   <= '0;
      word_q    <= '0;
      credit_q  <= '0;
      pending_q <= 1'b0;
      valid_q   <= 1'b0;
      data_q    <= '0;
    end else if (load_i) begin
      index_q   <= '0;
      word_q    <= '0;
      credit_q  <= MEM_CREDIT_W'(1);
      pending_q <= 1'b0;
      valid_q   <= 1'b0;
      data_q    <= '0;
    end else begin
      pending_q <= rd_req_o && rd_gnt_i;
      credit_q  <= credit_d[MEM_CREDIT_W] ? '1 : credit_d[MEM_CREDIT_W-1:0];

      if (pending_q) begin
        valid_q <= 1'b1;
        data_q  <= rd_data_i;
      end else if (taken) begin
        valid_q <= 1'b0;
      end

      if (taken) begin
        word_q <= word_q + 1'b1;
        if (word_q == RESULT_WORD_W'(RESULT_WORDS - 1)) begin
          index_q <= index_q + 1'b1;
        end
      end
    end
  end

  assign res_valid_o   = valid_q;
  assign res_data_o    = data_q;
  assign res_pending_o = queued;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_res_held, valid_q && !res_ready_i && !load_i |=> valid_q && $stable(data_q), clk_i,
              rst_ni)
  `LHS_ASSERT_I(a_credit_not_negative, !spend || (credit_q != '0), clk_i, rst_ni)
  `LHS_ASSERT_I(a_sent_le_queued, index_q <= results_i, clk_i, rst_ni)
  `LHS_ASSERT_I(a_one_word_in_flight, !(pending_q && valid_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_gnt_needs_req, !rd_gnt_i || rd_req_o, clk_i, rst_ni)

endmodule

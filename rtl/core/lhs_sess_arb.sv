// =============================================================================
// lhs_sess_arb.sv
// Round-robin arbiter for the session table
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_arb #(
  parameter int unsigned N     = 24,
  parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [    N-1:0] req_i,
  input  logic             take_i,
  output logic             valid_o,
  output logic [    N-1:0] grant_o,
  output logic [IDX_W-1:0] index_o
);

  // ===========================================================================
  // Priority mask
  // ===========================================================================

  // Requests at or above the bit after the last winner go first.
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_plain;

  assign masked_req = req_i & mask_q;

  always_comb begin
    grant_masked = '0;
    grant_plain  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        grant_masked    = '0;
        grant_masked[i] = 1'b1;
      end
      if (req_i[i]) begin
        grant_plain    = '0;
        grant_plain[i] = 1'b1;
      end
    end
  end

  assign grant_o = (masked_req != '0) ? grant_masked : grant_plain;
  assign valid_o = (req_i != '0);

  always_comb begin
    index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        index_o = IDX_W'(i);
      end
    end
  end

  // ===========================================================================
  // Pointer update
  // ===========================================================================

  always_comb begin
    mask_d = mask_q;
    if (take_i && valid_o) begin
      mask_d = '0;
      for (int i = 0; i < N; i++) begin
        mask_d[i] = (i > int'(index_o));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_grant_onehot, $onehot0(grant_o), clk_i, rst_ni)
  `LHS_ASSERT(a_grant_requested, (grant_o & ~req_i) == '0, clk_i, rst_ni)
  `LHS_ASSERT(a_take_valid, take_i |-> valid_o, clk_i, rst_ni)
  `LHS_ASSERT(a_index_range, int'(index_o) < int'(N), clk_i, rst_ni)

endmodule

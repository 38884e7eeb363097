// =============================================================================
// lhs_pwr_grant.sv
// Grant class priority and oldest-first selection
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_grant
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                              stop_i,
  input logic                              reserve_i,
  input logic                              reserve_session_i,
  input logic [NUM_SESS-1:0][NUM_SESS-1:0] older_i,

  // Requests that fit the budget in force and the ramp allowance
  input logic [NUM_SESS-1:0] start_i,
  input logic [NUM_SESS-1:0] raise_i,
  input logic                admit_reserved_i,
  input logic                admit_other_i,

  output logic [NUM_SESS-1:0] start_o,
  output logic [NUM_SESS-1:0] raise_o,
  output logic                admit_o
);


  function automatic logic [NUM_SESS-1:0] oldest(input logic [NUM_SESS-1:0] request,
                                                 input logic [NUM_SESS-1:0][NUM_SESS-1:0] older);
    logic [NUM_SESS-1:0] pick;
    for (int s = 0; s < NUM_SESS; s++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < NUM_SESS; j++) begin
        beaten = beaten | (request[j] & older[j][s]);
      end
      pick[s] = request[s] & ~beaten;
    end
    return pick;
  endfunction

  // ===========================================================================
  // Class priority
  // ===========================================================================

  logic [NUM_SESS-1:0] start_pick;
  logic [NUM_SESS-1:0] raise_pick;
  logic                start_any;
  logic                admit_reserved;
  logic                raise_any;

  assign start_pick     = oldest(start_i, older_i);
  assign raise_pick     = oldest(raise_i, older_i);
  assign start_any      = |start_i;
  assign admit_reserved = admit_reserved_i && !reserve_session_i;
  assign raise_any      = |raise_i && !reserve_i;

  always_comb begin
    start_o = '0;
    raise_o = '0;
    admit_o = 1'b0;
    if (!stop_i) begin
      if (start_any) begin
        start_o = start_pick;
      end else if (admit_reserved) begin
        admit_o = 1'b1;
      end else if (raise_any) begin
        raise_o = raise_pick;
      end else if (admit_other_i && !reserve_i) begin
        admit_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [2*NUM_SESS:0] grants;

  assign grants = {start_o, raise_o, admit_o};

  `LHS_ASSERT_I(a_one_grant, (grants & (grants - 1'b1)) == '0, clk_i, rst_ni)
  `LHS_ASSERT_I(a_no_grant_when_stopped, !stop_i || ({start_o, raise_o, admit_o} == '0), clk_i,
                rst_ni)

endmodule

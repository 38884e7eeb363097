// =============================================================================
// fv_lhs_pwr_unb_acct.sv
// Unbounded harness for the token budget accounting
// =============================================================================

module fv_lhs_pwr_unb_acct
  import lhs_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                pwr_req,
  input logic [   LEVEL_W-1:0]               pwr_level,
  input logic [NUM_LEVELS-1:0][BUDGET_W-1:0] shadow_level_budget,
  input logic [  BUDGET_W-1:0]               shadow_cap,
  input logic                                commit_apply,
  input logic                                settling,
  input logic                                grant,
  input logic [   TOTAL_W-1:0]               total_next,
  input logic [   TOTAL_W-1:0]               held_bound
);

  function automatic logic [TOTAL_W-1:0] budget_of(
      input logic [NUM_LEVELS-1:0][BUDGET_W-1:0] level_budget, input logic [BUDGET_W-1:0] cap,
      input logic [LEVEL_W-1:0] level);
    return TOTAL_W'((level_budget[level] < cap) ? level_budget[level] : cap);
  endfunction

  // ===========================================================================
  // Tables in force and held total
  // ===========================================================================

  // Both start from any value. The tables change only at a commit, and the
  // held total is that of the sessions behind lhs_pwr_budget.
  logic [NUM_LEVELS-1:0][BUDGET_W-1:0] level_budget_q;
  logic [  BUDGET_W-1:0]               cap_q;
  logic [   TOTAL_W-1:0]               total_q;

  always @(posedge clk) begin
    if (commit_apply) begin
      level_budget_q <= shadow_level_budget;
      cap_q          <= shadow_cap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else begin
      total_q <= total_next;
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                pwr_ack;
  logic                hold;
  logic [ LEVEL_W-1:0] level;
  logic [ LEVEL_W-1:0] level_requested;
  logic [BUDGET_W-1:0] budget_acked;
  logic [BUDGET_W-1:0] budget_in_force;
  logic                cut;
  logic                deciding;
  logic                answer;

  assign hold = commit_apply || settling;

  lhs_pwr_budget u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .pwr_req_i        (pwr_req),
    .pwr_level_i      (pwr_level),
    .pwr_ack_o        (pwr_ack),
    .level_budget_i   (level_budget_q),
    .cap_i            (cap_q),
    .held_bound_i     (held_bound),
    .hold_i           (hold),
    .level_o          (level),
    .level_requested_o(level_requested),
    .budget_acked_o   (budget_acked),
    .budget_in_force_o(budget_in_force),
    .cut_o            (cut),
    .deciding_o       (deciding),
    .answer_o         (answer)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  localparam int unsigned RESET_CYCLES = 2;

  logic [1:0]         age_q   = '0;
  logic               req_q   = 1'b0;
  logic               req2_q  = 1'b0;
  logic               ack_q   = 1'b0;
  logic [LEVEL_W-1:0] level_q = '0;
  logic               grant_open;

  // No grant during a cut, a decision or the settling after a commit (TOK-18)
  assign grant_open = grant && !cut && !deciding && !hold;

  always @(posedge clk) begin
    if (age_q != 2'(RESET_CYCLES)) begin
      age_q <= age_q + 2'd1;
    end
    req_q   <= pwr_req;
    req2_q  <= req_q;
    ack_q   <= pwr_ack;
    level_q <= pwr_level;

    // Reset in the first two cycles only, which flushes the request
    // synchronizer and the acknowledge
    if (age_q != 2'(RESET_CYCLES)) begin
      assume (!rst_n);
      assume (!pwr_req);
    end else begin
      assume (rst_n);
    end

    // Power controller handshake (section 8.2)
    if (age_q != 2'd0) begin
      assume (!(pwr_req && !ack_q) || (pwr_level == level_q));
      assume (!(pwr_req && !req_q) || !ack_q);
      assume (!(!pwr_req && req_q) || ack_q);
    end

    // A commit is applied outside a cut, with a repriced total that fits the
    // budget of the acknowledged level under the shadow tables (TOK-29)
    assume (!commit_apply || !cut);
    assume (!commit_apply || total_next <= budget_of(shadow_level_budget, shadow_cap, level));

    // Otherwise holdings fall, or rise by a grant that fits the budget in
    // force (TOK-19)
    if (!commit_apply) begin
      assume (total_next <= total_q || (grant_open && total_next <= TOTAL_W'(budget_in_force)));
    end

    // The lagging sum of lhs_pwr covers the held total while it is read
    assume (hold || held_bound >= total_q);
  end

  // ===========================================================================
  // Acknowledged level seen at the pins
  // ===========================================================================

  logic               ack_rise;
  logic [LEVEL_W-1:0] acked_level_q;
  logic [LEVEL_W-1:0] acked_level;
  logic [TOTAL_W-1:0] acked_budget;
  logic [TOTAL_W-1:0] request_budget;

  assign ack_rise       = pwr_ack && !ack_q;
  assign acked_level    = ack_rise ? pwr_level : acked_level_q;
  assign acked_budget   = budget_of(level_budget_q, cap_q, acked_level);
  assign request_budget = budget_of(level_budget_q, cap_q, pwr_level);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_level_q <= '0;
    end else begin
      acked_level_q <= acked_level;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Strengthening invariants for the induction. A request is answered
  // while the controller still holds it, and a cut keeps the budget of the
  // request it answers, because no commit is applied during a cut.
  logic               pending;
  logic [LEVEL_W-1:0] offered_level;
  logic [TOTAL_W-1:0] offered_budget;

  assign pending        = u_dut.u_handshake.pending_q;
  assign offered_level  = u_dut.u_handshake.data_q;
  assign offered_budget = budget_of(level_budget_q, cap_q, offered_level);

  always @(posedge clk) begin
    if (age_q == 2'(RESET_CYCLES)) begin
      i_sync: assert (u_dut.u_handshake.u_req_sync.stage_q == {req2_q, req_q});
      i_pending: assert (!pending || (pwr_req && req_q && req2_q && !pwr_ack && !ack_q &&
                                      !u_dut.u_handshake.withdrawn_q &&
                                      offered_level == pwr_level));
      i_acked: assert (!pwr_ack || (!pending && level == offered_level));
      i_acked_pins: assert (!ack_rise || (pwr_level == offered_level));
      i_acked_level: assert (acked_level == level);
      i_cut: assert (!cut || (pending && TOTAL_W'(u_dut.cut_budget_q) == offered_budget &&
                              offered_budget < TOTAL_W'(budget_acked)));
      i_total: assert (total_q <= TOTAL_W'(budget_acked));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_total_within_acked: assert (total_q <= acked_budget);
      a_total_within_force: assert (cut || total_q <= TOTAL_W'(budget_in_force));
      a_ack_fits: assert (!ack_rise || total_q <= request_budget);

      c_cut: cover (cut && total_q > TOTAL_W'(budget_in_force));
      c_cut_acked: cover (ack_rise && $past(cut) && total_q != '0);
      c_rise_acked: cover (ack_rise && !$past(cut) && acked_level != acked_level_q);
      c_full_grant: cover (grant_open && total_next == TOTAL_W'(budget_in_force) &&
                           total_next > total_q);
      c_commit: cover (commit_apply && total_next != '0);
    end
  end

endmodule

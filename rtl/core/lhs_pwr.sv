// =============================================================================
// lhs_pwr.sv
// Token manager
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS    = NUM_PART,
  parameter int unsigned RAMP_CYCLES = RAMP_WINDOW,
  parameter int unsigned RAMP_MARGIN = 16,
  parameter int unsigned RAMP_SLOT   = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // Power controller
  input  logic               pwr_req_i,
  input  logic [LEVEL_W-1:0] pwr_level_i,
  output logic               pwr_ack_o,

  // Registers
  input  lhs_cfg_t    cfg_i,
  input  lhs_tables_t tables_i,
  input  lhs_tables_t shadow_i,
  input  logic        commit_pending_i,
  output logic        commit_apply_o,

  // Session selection
  input  logic                    offer_valid_i,
  input  lhs_cmd_t                offer_cmd_i,
  input  logic     [  COST_W-1:0] offer_cost_i,
  input  logic                    offer_reserved_i,
  output logic                    offer_take_o,
  input  logic                    reserve_valid_i,
  input  logic     [  COST_W-1:0] reserve_cost_i,
  output logic     [ TOTAL_W-1:0] room_o,
  output logic     [BUDGET_W-1:0] budget_in_force_o,

  // Session table
  output logic                                admit_o,
  output logic      [  PART_W-1:0]            admit_part_o,
  output lhs_cmd_t                            admit_cmd_o,
  output logic      [NUM_SESS-1:0]            rate_req_o,
  output rate_msg_t [NUM_SESS-1:0]            rate_msg_o,
  input  logic      [NUM_SESS-1:0]            rate_ready_i,
  input  logic      [NUM_SESS-1:0]            iso_ready_i,
  input  logic      [NUM_SESS-1:0]            loaded_i,
  input  logic      [NUM_SESS-1:0]            rate_done_i,
  input  rate_msg_t [NUM_SESS-1:0]            rate_done_msg_i,
  input  logic      [NUM_SESS-1:0]            stall_i,
  input  logic      [NUM_SESS-1:0][SEQ_W-1:0] stall_epoch_i,
  input  logic      [NUM_SESS-1:0]            end_i,

  // Status
  output lhs_pwr_status_t                            pwr_status_o,
  output logic            [NUM_SESS-1:0][COST_W-1:0] held_tokens_o
);


  localparam int unsigned ROOM_W = TOTAL_W + 2;
  localparam int unsigned MODE_W = 2;

  // A grant stays charged 16 cycles beyond the 256-cycle window, because the
  // delay from a grant to its first shift period at the ports varies by about
  // 10 cycles (a full down FIFO and the wait for a rate point). Only the
  // bounded proofs set a shorter window, margin and slot.
  localparam int unsigned RAMP_HOLD = RAMP_CYCLES + RAMP_MARGIN;

  typedef enum logic [MODE_W-1:0] {
    SOLVE_NONE    = 2'd0,
    SOLVE_CUT     = 2'd1,
    SOLVE_COMMIT  = 2'd2,
    SOLVE_RESERVE = 2'd3
  } solve_mode_e;

  // ===========================================================================
  // Sessions
  // ===========================================================================

  logic            [NUM_SESS-1:0]               live;
  logic            [NUM_SESS-1:0]               started;
  logic            [NUM_SESS-1:0]               confirmed;
  logic            [NUM_SESS-1:0]               paused;
  logic            [NUM_SESS-1:0]               outstanding;
  logic            [NUM_SESS-1:0]               waited;
  sess_kind_e      [NUM_SESS-1:0]               sess_kind;
  toggle_mode_e    [NUM_SESS-1:0]               mode;
  launch_e         [NUM_SESS-1:0]               launch;
  logic            [NUM_SESS-1:0]               loaded;
  logic            [NUM_SESS-1:0][   DIV_W-1:0] div;
  logic            [NUM_SESS-1:0][  COST_W-1:0] held;
  logic            [NUM_SESS-1:0][NUM_SESS-1:0] older;

  logic            [NUM_SESS-1:0]               start_req;
  logic            [NUM_SESS-1:0]               raise_req;
  logic            [NUM_SESS-1:0][  COST_W-1:0] raise_amount;
  logic            [NUM_SESS-1:0]               grant_start;
  logic            [NUM_SESS-1:0]               grant_raise;
  logic                                         grant_admit;
  logic            [NUM_SESS-1:0]               admit_hot;
  logic            [NUM_SESS-1:0]               offer_part_hot;

  logic            [NUM_SESS-1:0]               solve_throttle;
  logic            [NUM_SESS-1:0]               solve_pause;
  logic                                         solve_current;
  solve_mode_e                                  solve_mode;
  logic            [ TOTAL_W-1:0]               solve_total;
  logic                                         commit_apply;
  logic                                         settling;
  logic                                         stop;
  logic            [BUDGET_W-1:0]               shadow_budget;
  logic            [ TOTAL_W-1:0]               room_free;
  logic signed     [  ROOM_W-1:0]               room;
  logic signed     [  ROOM_W-1:0]               room_base_q;
  logic                                         room_busy_q;
  logic signed     [  COST_W+1:0]               ramp_left;
  logic                                         ramp_busy;

  lhs_pwr_prices_t [NUM_SESS-1:0]               prices;
  logic            [NUM_SESS-1:0]               slow_valid;
  logic            [NUM_SESS-1:0]               rate_valid;
  logic            [NUM_SESS-1:0]               price_write;
  lhs_pwr_prices_t [NUM_SESS-1:0]               shadow_prices;
  logic            [NUM_SESS-1:0]               shadow_slow_valid;
  logic            [NUM_SESS-1:0]               shadow_rate_valid;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      offer_part_hot[s] = (offer_cmd_i.part == PART_W'(s));
    end
  end

  assign admit_hot = grant_admit ? offer_part_hot : '0;

  lhs_pwr_sess #(
    .NUM_SESS(NUM_SESS)
  ) u_sess (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wait_bound_i    (cfg_i.wait_bound),
    .prices_i        (prices),
    .slow_valid_i    (slow_valid),
    .rate_valid_i    (rate_valid),
    .price_write_i   (price_write),
    .shadow_prices_i (shadow_prices),
    .commit_apply_i  (commit_apply),
    .room_i          (room_base_q),
    .room_busy_i     (room_busy_q),
    .allow_i         (ramp_left),
    .allow_busy_i    (ramp_busy),
    .start_req_o     (start_req),
    .raise_req_o     (raise_req),
    .raise_amount_o  (raise_amount),
    .grant_start_i   (grant_start),
    .grant_raise_i   (grant_raise),
    .admit_i         (admit_hot),
    .admit_kind_i    (offer_cmd_i.kind),
    .admit_mode_i    (offer_cmd_i.mode),
    .admit_launch_i  (offer_cmd_i.launch),
    .admit_target_i  (offer_cmd_i.target_div),
    .admit_cost_i    (offer_cost_i),
    .solve_current_i (solve_current),
    .solve_throttle_i(solve_throttle),
    .solve_pause_i   (solve_pause),
    .rate_req_o      (rate_req_o),
    .rate_msg_o      (rate_msg_o),
    .rate_ready_i    (rate_ready_i),
    .iso_ready_i     (iso_ready_i),
    .loaded_i        (loaded_i),
    .rate_done_i     (rate_done_i),
    .rate_done_msg_i (rate_done_msg_i),
    .stall_i         (stall_i),
    .stall_epoch_i   (stall_epoch_i),
    .end_i           (end_i),
    .live_o          (live),
    .started_o       (started),
    .confirmed_o     (confirmed),
    .paused_o        (paused),
    .outstanding_o   (outstanding),
    .waited_o        (waited),
    .sess_kind_o     (sess_kind),
    .mode_o          (mode),
    .launch_o        (launch),
    .loaded_o        (loaded),
    .div_o           (div),
    .held_o          (held),
    .older_o         (older)
  );

  // ===========================================================================
  // Prices
  // ===========================================================================

  // The shadow prices become the prices in force at a commit, so nothing
  // waits for a repricing after it.
  lhs_pwr_price_key_t [NUM_SESS-1:0] shadow_keys;
  logic               [NUM_SESS-1:0] shadow_ok;
  lhs_pwr_price_key_t [NUM_SESS-1:0] unused_live_keys;
  logic               [NUM_SESS-1:0] unused_live_ok;
  logic               [NUM_SESS-1:0] unused_shadow_write;

  lhs_pwr_pricer #(
    .NUM_SESS(NUM_SESS)
  ) u_price_live (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .base_i       (tables_i.base),
    .mbase_i      (tables_i.mbase),
    .factor_i     (tables_i.factor),
    .live_i       (live),
    .kind_i       (sess_kind),
    .mode_i       (mode),
    .launch_i     (launch),
    .loaded_i     (loaded),
    .div_i        (div),
    .load_i       (commit_apply),
    .load_base_i  (shadow_i.base),
    .load_mbase_i (shadow_i.mbase),
    .load_factor_i(shadow_i.factor),
    .load_prices_i(shadow_prices),
    .load_keys_i  (shadow_keys),
    .load_ok_i    (shadow_ok),
    .prices_o     (prices),
    .keys_o       (unused_live_keys),
    .ok_o         (unused_live_ok),
    .slow_valid_o (slow_valid),
    .rate_valid_o (rate_valid),
    .write_o      (price_write)
  );

  lhs_pwr_pricer #(
    .NUM_SESS(NUM_SESS)
  ) u_price_shadow (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .base_i       (shadow_i.base),
    .mbase_i      (shadow_i.mbase),
    .factor_i     (shadow_i.factor),
    .live_i       (live),
    .kind_i       (sess_kind),
    .mode_i       (mode),
    .launch_i     (launch),
    .loaded_i     (loaded),
    .div_i        (div),
    .load_i       (1'b0),
    .load_base_i  (shadow_i.base),
    .load_mbase_i (shadow_i.mbase),
    .load_factor_i(shadow_i.factor),
    .load_prices_i(shadow_prices),
    .load_keys_i  (shadow_keys),
    .load_ok_i    (shadow_ok),
    .prices_o     (shadow_prices),
    .keys_o       (shadow_keys),
    .ok_o         (shadow_ok),
    .slow_valid_o (shadow_slow_valid),
    .rate_valid_o (shadow_rate_valid),
    .write_o      (unused_shadow_write)
  );

  // ===========================================================================
  // Held total
  // ===========================================================================

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = (NUM_SESS + GROUPS - 1) / GROUPS;
  localparam int unsigned PADDED = GROUPS * GROUP_SIZE;

  logic [GROUPS-1:0][TOTAL_W-1:0] partial_d, partial_q;
  logic [ PADDED-1:0][COST_W-1:0] held_padded;
  logic [TOTAL_W-1:0]             partial_sum;
  logic [TOTAL_W-1:0]             total_q;
  logic [TOTAL_W-1:0]             grant1_q;
  logic [TOTAL_W-1:0]             grant2_q;
  logic [TOTAL_W-1:0]             grant_amount;
  logic [ COST_W-1:0]             draw_amount;
  logic [TOTAL_W-1:0]             held_bound;

  assign held_padded = (PADDED * COST_W)'(held);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      partial_d[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        partial_d[g] = partial_d[g] + TOTAL_W'(held_padded[g*GROUP_SIZE+k]);
      end
    end
    partial_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      partial_sum = partial_sum + partial_q[g];
    end
  end

  // The tree lags two cycles, so the grants of those cycles are added back
  assign held_bound = total_q + grant1_q + grant2_q;

  // ===========================================================================
  // Budget handshake
  // ===========================================================================

  logic [ LEVEL_W-1:0] level;
  logic [ LEVEL_W-1:0] level_requested;
  logic [BUDGET_W-1:0] budget_acked;
  logic [BUDGET_W-1:0] budget_in_force;
  logic                cut;
  logic                deciding;
  logic                answer;

  lhs_pwr_budget u_budget (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pwr_req_i        (pwr_req_i),
    .pwr_level_i      (pwr_level_i),
    .pwr_ack_o        (pwr_ack_o),
    .level_budget_i   (tables_i.level_budget),
    .cap_i            (tables_i.cap),
    .held_bound_i     (held_bound),
    .hold_i           (commit_apply || settling),
    .level_o          (level),
    .level_requested_o(level_requested),
    .budget_acked_o   (budget_acked),
    .budget_in_force_o(budget_in_force),
    .cut_o            (cut),
    .deciding_o       (deciding),
    .answer_o         (answer)
  );

  // ===========================================================================
  // Headroom and ramp allowance
  // ===========================================================================

  logic [TOTAL_W-1:0] ramp_spent;

  // The headroom and the allowance are registered and leave out the grant of
  // the last cycle. A grant that takes budget or ramp therefore waits while
  // the last cycle's grant took the same, which keeps the subtraction off the
  // grant path.
  assign room      = room_base_q - ROOM_W'(signed'({1'b0, grant1_q}));
  assign room_free = (room > 0) ? TOTAL_W'(room) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q   <= '0;
      total_q     <= '0;
      grant1_q    <= '0;
      grant2_q    <= '0;
      room_base_q <= '0;
      room_busy_q <= 1'b0;
    end else begin
      partial_q <= partial_d;
      total_q <= partial_sum;
      grant1_q <= grant_amount;
      grant2_q <= grant1_q;
      room_busy_q <= (grant_amount != '0);
      room_base_q <= ROOM_W'(signed'({1'b0, budget_in_force})) -
                     ROOM_W'(signed'({1'b0, partial_sum})) -
                     ROOM_W'(signed'({1'b0, grant1_q}));
    end
  end

  lhs_pwr_ramp #(
    .WINDOW     (RAMP_CYCLES),
    .MARGIN     (RAMP_MARGIN),
    .SLOT_CYCLES(RAMP_SLOT)
  ) u_ramp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .step_i (tables_i.ramp_step),
    .draw_i (draw_amount),
    .allow_o(ramp_left),
    .busy_o (ramp_busy),
    .spent_o(ramp_spent)
  );

  // ===========================================================================
  // Commit control
  // ===========================================================================

  lhs_pwr_commit #(
    .NUM_SESS(NUM_SESS)
  ) u_commit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .commit_pending_i(commit_pending_i),
    .shadow_i        (shadow_i),
    .level_i         (level),
    .cut_i           (cut),
    .live_i          (live),
    .paused_i        (paused),
    .shadow_valid_i  (shadow_rate_valid & shadow_slow_valid),
    .solve_commit_i  (solve_current && (solve_mode == SOLVE_COMMIT)),
    .solve_total_i   (solve_total),
    .commit_apply_o  (commit_apply),
    .settling_o      (settling),
    .shadow_budget_o (shadow_budget)
  );

  // Grants also wait while a budget request is being decided
  assign stop = cut || deciding || commit_pending_i || settling;

  // ===========================================================================
  // Reservations
  // ===========================================================================

  // Decided one cycle ahead from registers, so the budget lookup stays off
  // the grant path. A reservation therefore starts and ends one cycle late.
  logic [NUM_SESS-1:0] session_reserve;
  logic [NUM_SESS-1:0] session_reserve_pick;
  logic [  COST_W-1:0] session_reserve_cost;
  logic                reserve_session_q;
  logic                reserve_any_q;
  logic [  COST_W-1:0] reserve_cost_q;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      session_reserve[s] = live[s] && paused[s] && slow_valid[s] && waited[s] &&
                           (prices[s].slow <= COST_W'(tables_i.ramp_step)) &&
                           (prices[s].slow <= COST_W'(budget_in_force));
    end
    for (int s = 0; s < NUM_SESS; s++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < NUM_SESS; j++) begin
        beaten = beaten | (session_reserve[j] & older[j][s]);
      end
      session_reserve_pick[s] = session_reserve[s] & ~beaten;
    end
    session_reserve_cost = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      session_reserve_cost = session_reserve_cost | (session_reserve_pick[s] ? prices[s].slow : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_session_q <= 1'b0;
      reserve_any_q     <= 1'b0;
      reserve_cost_q    <= '0;
    end else begin
      reserve_session_q <= |session_reserve;
      reserve_any_q     <= (|session_reserve) ||
                           (reserve_valid_i && (TOTAL_W'(reserve_cost_i) <= TOTAL_W'(budget_in_force)));
      reserve_cost_q <= (|session_reserve) ? session_reserve_cost : reserve_cost_i;
    end
  end

  // ===========================================================================
  // Solver
  // ===========================================================================

  logic [ TOTAL_W-1:0]             solve_target;
  logic [   TOTAL_W:0]             reserve_left;
  logic                            reserve_fits;
  logic [NUM_SESS-1:0][COST_W-1:0] solve_now;
  logic [NUM_SESS-1:0][COST_W-1:0] solve_low;
  logic                            solve_valid;
  logic [  MODE_W-1:0]             solve_mode_out;

  // The reserved cost was checked against the budget of the cycle before. A
  // commit or a cut can lower the budget since, so the subtraction is taken
  // one bit wider and a reservation whose cost no longer fits throttles
  // nothing in that cycle rather than solving for a wrapped target.
  assign reserve_left = {1'b0, TOTAL_W'(budget_in_force)} - {1'b0, TOTAL_W'(reserve_cost_q)};
  assign reserve_fits = !reserve_left[TOTAL_W];

  always_comb begin
    solve_mode   = SOLVE_NONE;
    solve_target = '0;
    if (cut) begin
      solve_mode   = SOLVE_CUT;
      solve_target = TOTAL_W'(budget_in_force);
    end else if (commit_pending_i) begin
      solve_mode   = SOLVE_COMMIT;
      solve_target = TOTAL_W'(shadow_budget);
    end else if (reserve_any_q && reserve_fits) begin
      solve_mode   = SOLVE_RESERVE;
      solve_target = reserve_left[TOTAL_W-1:0];
    end

    // Running sessions are priced at divider 16, the others at their holding.
    // A running session whose divider-16 price is still being recomputed also
    // counts at its holding, so the solve never waits for a price.
    for (int s = 0; s < NUM_SESS; s++) begin
      if (solve_mode == SOLVE_COMMIT) begin
        solve_now[s] = (live[s] && !paused[s]) ? shadow_prices[s].now : '0;
        solve_low[s] = (live[s] && !paused[s]) ? shadow_prices[s].slow : '0;
      end else begin
        solve_now[s] = held[s];
        solve_low[s] = (started[s] && !paused[s] && slow_valid[s]) ? prices[s].slow : held[s];
      end
    end
  end

  lhs_pwr_solve #(
    .NUM_SESS(NUM_SESS),
    .MODE_W  (MODE_W)
  ) u_solve (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (solve_mode != SOLVE_NONE),
    .mode_i       (solve_mode),
    .allow_pause_i(solve_mode != SOLVE_RESERVE),
    .target_i     (solve_target),
    .now_i        (solve_now),
    .low_i        (solve_low),
    .older_i      (older),
    .valid_o      (solve_valid),
    .mode_o       (solve_mode_out),
    .total_now_o  (solve_total),
    .throttle_o   (solve_throttle),
    .pause_o      (solve_pause)
  );

  assign solve_current = solve_valid && (solve_mode_out == solve_mode);

  // ===========================================================================
  // Grants
  // ===========================================================================

  logic admit_fit;
  logic admit_reserved;
  logic admit_other;

  assign admit_fit = offer_valid_i && !room_busy_q && ($signed(
      {2'b00, TOTAL_W'(offer_cost_i)}
  ) <= room_base_q) && ((offer_part_hot & live) == '0) && (offer_part_hot != '0);
  assign admit_reserved = admit_fit && offer_reserved_i;
  assign admit_other = admit_fit && !offer_reserved_i;

  lhs_pwr_grant #(
    .NUM_SESS(NUM_SESS)
  ) u_grant (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stop_i           (stop),
    .reserve_i        (reserve_any_q),
    .reserve_session_i(reserve_session_q),
    .older_i          (older),
    .start_i          (start_req),
    .raise_i          (raise_req),
    .admit_reserved_i (admit_reserved),
    .admit_other_i    (admit_other),
    .start_o          (grant_start),
    .raise_o          (grant_raise),
    .admit_o          (grant_admit)
  );

  // Budget and ramp amounts of the grant. At most one grant is made, so the
  // amounts are ORed rather than chained through a priority mux.
  always_comb begin
    grant_amount = grant_admit ? TOTAL_W'(offer_cost_i) : '0;
    draw_amount  = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      grant_amount = grant_amount |
                     ((grant_start[s] && paused[s]) ? TOTAL_W'(prices[s].slow) : '0) |
                     (grant_raise[s] ? TOTAL_W'(raise_amount[s]) : '0);
      draw_amount  = draw_amount |
                     ((grant_start[s] && !started[s] && !paused[s]) ? held[s] : '0) |
                     ((grant_start[s] && started[s] && paused[s]) ? prices[s].slow : '0) |
                     (grant_raise[s] ? raise_amount[s] : '0);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_o      <= 1'b0;
      admit_part_o <= '0;
      admit_cmd_o  <= '0;
    end else begin
      admit_o      <= grant_admit;
      admit_part_o <= offer_cmd_i.part;
      admit_cmd_o  <= offer_cmd_i;
    end
  end

  assign offer_take_o      = grant_admit;
  assign room_o            = room_free;
  assign budget_in_force_o = budget_in_force;
  assign commit_apply_o    = commit_apply;
  assign held_tokens_o     = held;

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.enable, cfg_i.cgroup, cfg_i.ring_base, cfg_i.ring_size,
                        cfg_i.ring_tail, ramp_spent, confirmed, outstanding};

  assign pwr_status_o.level = level_requested;
  assign pwr_status_o.cut_active = cut;
  assign pwr_status_o.reserve_active = reserve_any_q;
  assign pwr_status_o.grants_stopped = stop;
  assign pwr_status_o.budget_acked = budget_acked;
  assign pwr_status_o.budget_in_force = budget_in_force;
  assign pwr_status_o.held_total = total_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [TOTAL_W-1:0] held_exact;
  logic [TOTAL_W-1:0] commit_exact;

  always_comb begin
    held_exact   = '0;
    commit_exact = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      held_exact   = held_exact + TOTAL_W'(held[s]);
      commit_exact = commit_exact + TOTAL_W'((live[s] && !paused[s]) ? shadow_prices[s].now : '0);
    end
  end

  logic [2*NUM_SESS:0] grants;

  assign grants = {grant_start, grant_raise, grant_admit};

  // Token total, through cuts, commits, pauses and resumes
  `LHS_ASSERT_I(a_held_within_acked, held_exact <= TOTAL_W'(budget_acked), clk_i, rst_ni)
  `LHS_ASSERT_I(a_held_within_force, cut || held_exact <= TOTAL_W'(budget_in_force), clk_i, rst_ni)
  `LHS_ASSERT(a_cut_held_never_rises, cut && $past(cut) |-> held_exact <= $past(held_exact), clk_i,
              rst_ni)
  `LHS_ASSERT_I(a_grant_within_budget,
                (held_exact + grant_amount) <= TOTAL_W'(budget_in_force) || grant_amount == '0,
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_commit_fits, !commit_apply || commit_exact <= TOTAL_W'(shadow_budget), clk_i,
                rst_ni)
  `LHS_ASSERT_I(a_draw_within_ramp, draw_amount == '0 || (!ramp_busy && $signed
                ({2'b00, draw_amount}) <= ramp_left), clk_i, rst_ni)
  `LHS_ASSERT_I(a_no_grant_in_cut, !cut || (grant_amount == '0 && draw_amount == '0), clk_i, rst_ni)

  // A reservation never solves for more than the budget in force
  `LHS_ASSERT_I(a_reserve_target_fits,
                solve_mode != SOLVE_RESERVE || solve_target <= TOTAL_W'(budget_in_force), clk_i,
                rst_ni)

  // A cut is acknowledged only once the held total fits the new budget
  `LHS_ASSERT_I(a_cut_ack_fits, !(answer && cut) || held_exact <= TOTAL_W'(budget_in_force), clk_i,
                rst_ni)

  // All or nothing: nothing while idle or paused, else the whole price
  for (genvar s = 0; s < NUM_SESS; s++) begin : g_assert
    `LHS_ASSERT_I(a_idle_holds_nothing, live[s] || held[s] == '0, clk_i, rst_ni)
    `LHS_ASSERT_I(a_paused_holds_nothing, !paused[s] || held[s] == '0, clk_i, rst_ni)
    `LHS_ASSERT_I(a_booked_whole_slow,
                  !(live[s] && !paused[s] && slow_valid[s]) || held[s] >= prices[s].slow, clk_i,
                  rst_ni)
    `LHS_ASSERT_I(
        a_running_whole_price,
        !(live[s] && started[s] && !paused[s] && rate_valid[s]) || held[s] >= prices[s].now, clk_i,
        rst_ni)
    `LHS_ASSERT_I(a_raise_after_confirm, !grant_raise[s] || (confirmed[s] && !outstanding[s]),
                  clk_i, rst_ni)
  end

  `LHS_ASSERT_I(a_one_grant, (grants & (grants - 1'b1)) == '0, clk_i, rst_ni)
  `LHS_ASSERT_I(a_req_when_ready, (rate_req_o & ~rate_ready_i) == '0, clk_i, rst_ni)
  `LHS_ASSERT_I(a_take_on_offer, !offer_take_o || offer_valid_i, clk_i, rst_ni)
  `LHS_ASSERT_I(a_bound_covers_held, settling || held_exact <= held_bound, clk_i, rst_ni)

`ifndef SYNTHESIS
`ifndef FORMAL
  // Ramp amounts of the last RAMP_HOLD cycles, kept apart from the slot ring.
  // The history is left out of proofs, which check the ring in lhs_pwr_ramp.
  logic [RAMP_HOLD-1:0][COST_W-1:0] ramp_history_q;
  logic [  TOTAL_W-1:0]             ramp_window_q;
  logic [  TOTAL_W-1:0]             ramp_window;

  assign ramp_window = ramp_window_q + TOTAL_W'(draw_amount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_history_q <= '0;
      ramp_window_q  <= '0;
    end else begin
      ramp_history_q <= {ramp_history_q[RAMP_HOLD-2:0], draw_amount};
      ramp_window_q  <= ramp_window - TOTAL_W'(ramp_history_q[RAMP_HOLD-2]);
    end
  end

  `LHS_ASSERT_I(a_ramp_rolling_window,
                draw_amount == '0 || ramp_window <= TOTAL_W'(tables_i.ramp_step), clk_i, rst_ni)
`endif
`endif

endmodule

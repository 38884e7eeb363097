// =============================================================================
// lhs_pwr.sv
// Token manager
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Power controller
  input  logic                                pwr_req_i,
  input  logic [LEVEL_W-1:0]                  pwr_level_i,
  output logic                                pwr_ack_o,

  // Registers
  input  lhs_cfg_t                            cfg_i,
  input  lhs_tables_t                         tables_i,
  input  lhs_tables_t                         shadow_i,
  input  logic                                commit_pending_i,
  output logic                                commit_apply_o,

  // Session selection
  input  logic                                offer_valid_i,
  input  lhs_cmd_t                            offer_cmd_i,
  input  logic [COST_W-1:0]                   offer_cost_i,
  input  logic                                offer_reserved_i,
  output logic                                offer_take_o,
  input  logic                                reserve_valid_i,
  input  logic [COST_W-1:0]                   reserve_cost_i,
  output logic [TOTAL_W-1:0]                  room_o,
  output logic [BUDGET_W-1:0]                 budget_in_force_o,

  // Session table
  output logic                                admit_o,
  output logic [PART_W-1:0]                   admit_part_o,
  output lhs_cmd_t                            admit_cmd_o,
  output logic [NUM_SESS-1:0]                 rate_req_o,
  output rate_msg_t [NUM_SESS-1:0]            rate_msg_o,
  input  logic [NUM_SESS-1:0]                 rate_ready_i,
  input  logic [NUM_SESS-1:0]                 iso_ready_i,
  input  logic [NUM_SESS-1:0]                 loaded_i,
  input  logic [NUM_SESS-1:0]                 rate_done_i,
  input  rate_msg_t [NUM_SESS-1:0]            rate_done_msg_i,
  input  logic [NUM_SESS-1:0]                 stall_i,
  input  logic [NUM_SESS-1:0][SEQ_W-1:0]      stall_epoch_i,
  input  logic [NUM_SESS-1:0]                 end_i,

  // Status
  output lhs_pwr_status_t                     pwr_status_o,
  output logic [NUM_SESS-1:0][COST_W-1:0]     held_tokens_o
);


  localparam int unsigned ROOM_W     = TOTAL_W + 2;
  localparam int unsigned PRICE_KEY  = DIV_W + 1;
  localparam int unsigned SETTLE     = 5;
  localparam int unsigned SETTLE_W   = 3;
  localparam int unsigned COMMIT_LAG = 7;
  localparam int unsigned MODE_W     = 2;

  localparam logic [DIV_W-1:0] DIV_SLOW = DIV_W'(DIV_MAX);
  localparam logic [DIV_W-1:0] DIV_FAST = DIV_W'(DIV_MIN);

  typedef enum logic [2:0] {
    KIND_START    = 3'd0,
    KIND_RESUME   = 3'd1,
    KIND_RAISE    = 3'd2,
    KIND_THROTTLE = 3'd3,
    KIND_PAUSE    = 3'd4
  } rate_kind_e;

  typedef enum logic [MODE_W-1:0] {
    SOLVE_NONE    = 2'd0,
    SOLVE_CUT     = 2'd1,
    SOLVE_COMMIT  = 2'd2,
    SOLVE_RESERVE = 2'd3
  } solve_mode_e;

  // Until the first load is complete a session is priced at no less than plain
  function automatic logic [FACTOR_W-1:0] factor_of(
      input logic [NUM_MODES-1:0][FACTOR_W-1:0] factor,
      input toggle_mode_e mode,
      input logic loaded);
    return (loaded || factor[mode] >= factor[TOGGLE_PLAIN]) ? factor[mode] : factor[TOGGLE_PLAIN];
  endfunction

  // ===========================================================================
  // Session state
  // ===========================================================================

  logic         [NUM_SESS-1:0]                   live_d, live_q;
  logic         [NUM_SESS-1:0]                   started_d, started_q;
  logic         [NUM_SESS-1:0]                   confirmed_d, confirmed_q;
  logic         [NUM_SESS-1:0]                   iso_seen_d, iso_seen_q;
  logic         [NUM_SESS-1:0]                   paused_d, paused_q;
  logic         [NUM_SESS-1:0]                   loaded_d, loaded_q;
  logic         [NUM_SESS-1:0]                   reprice_d, reprice_q;
  logic         [NUM_SESS-1:0]                   outstanding_d, outstanding_q;
  rate_kind_e   [NUM_SESS-1:0]                   kind_d, kind_q;
  logic         [NUM_SESS-1:0][SEQ_W-1:0]        seq_d, seq_q;
  logic         [NUM_SESS-1:0][SEQ_W-1:0]        epoch_d, epoch_q;
  toggle_mode_e [NUM_SESS-1:0]                   mode_d, mode_q;
  logic         [NUM_SESS-1:0][DIV_W-1:0]        target_d, target_q;
  logic         [NUM_SESS-1:0][DIV_W-1:0]        div_d, div_q;
  logic         [NUM_SESS-1:0][COST_W-1:0]       held_d, held_q;
  logic         [NUM_SESS-1:0][WAIT_BOUND_W-1:0] pause_wait_d, pause_wait_q;
  logic         [NUM_SESS-1:0][NUM_SESS-1:0]     older_d, older_q;

  // ===========================================================================
  // Prices
  // ===========================================================================

  logic [NUM_SESS-1:0][COST_W-1:0] price_next;
  logic [NUM_SESS-1:0][COST_W-1:0] price_now;
  logic [NUM_SESS-1:0][COST_W-1:0] price_slow;
  logic [NUM_SESS-1:0][COST_W-1:0] shadow_now;
  logic [NUM_SESS-1:0][COST_W-1:0] shadow_slow;
  logic [NUM_SESS-1:0]             price_valid;
  logic [NUM_SESS-1:0]             shadow_valid;
  logic [NUM_SESS-1:0]             slow_valid;
  logic [SETTLE_W-1:0]             settle_q;
  logic                            commit_apply;

  for (genvar s = 0; s < NUM_SESS; s++) begin : g_price
    logic [FACTOR_W-1:0]  factor;
    logic [FACTOR_W-1:0]  shadow_factor;
    logic [DIV_W-1:0]     div_next;
    logic [PRICE_KEY-1:0] key;
    logic [PRICE_KEY-1:0] key_next;
    logic [PRICE_KEY-1:0] key_now;
    logic [PRICE_KEY-1:0] key_slow;
    logic [PRICE_KEY-1:0] key_slow_in;
    logic [PRICE_KEY-1:0] key_shadow_now;
    logic [PRICE_KEY-1:0] key_shadow_slow;

    assign factor        = factor_of(tables_i.factor, mode_q[s], loaded_q[s]);
    assign shadow_factor = factor_of(shadow_i.factor, mode_q[s], loaded_q[s]);
    assign div_next      = (div_q[s] > DIV_FAST) ? div_q[s] - DIV_W'(1) : div_q[s];
    assign key           = {div_q[s], loaded_q[s]};
    assign key_slow_in   = {DIV_SLOW, loaded_q[s]};

    lhs_pwr_price #(
      .KEY_W (PRICE_KEY)
    ) u_next (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .base_i   (tables_i.base[s]),
      .factor_i (factor),
      .div_i    (div_next),
      .key_i    (key),
      .cost_o   (price_next[s]),
      .key_o    (key_next)
    );

    lhs_pwr_price #(
      .KEY_W (PRICE_KEY)
    ) u_now (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .base_i   (tables_i.base[s]),
      .factor_i (factor),
      .div_i    (div_q[s]),
      .key_i    (key),
      .cost_o   (price_now[s]),
      .key_o    (key_now)
    );

    lhs_pwr_price #(
      .KEY_W (PRICE_KEY)
    ) u_slow (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .base_i   (tables_i.base[s]),
      .factor_i (factor),
      .div_i    (DIV_SLOW),
      .key_i    (key_slow_in),
      .cost_o   (price_slow[s]),
      .key_o    (key_slow)
    );

    lhs_pwr_price #(
      .KEY_W (PRICE_KEY)
    ) u_shadow_now (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .base_i   (shadow_i.base[s]),
      .factor_i (shadow_factor),
      .div_i    (div_q[s]),
      .key_i    (key),
      .cost_o   (shadow_now[s]),
      .key_o    (key_shadow_now)
    );

    lhs_pwr_price #(
      .KEY_W (PRICE_KEY)
    ) u_shadow_slow (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .base_i   (shadow_i.base[s]),
      .factor_i (shadow_factor),
      .div_i    (DIV_SLOW),
      .key_i    (key),
      .cost_o   (shadow_slow[s]),
      .key_o    (key_shadow_slow)
    );

    // Keys differ only while a price is still in the pipeline
    assign price_valid[s]  = (key_next == key) && (key_now == key) && slow_valid[s];
    assign slow_valid[s]   = (key_slow == key_slow_in) && (settle_q == '0);
    assign shadow_valid[s] = (key_shadow_now == key) && (key_shadow_slow == key);
  end

  // ===========================================================================
  // Held total
  // ===========================================================================

  localparam int unsigned GROUPS     = 4;
  localparam int unsigned GROUP_SIZE = (NUM_SESS + GROUPS - 1) / GROUPS;
  localparam int unsigned PADDED     = GROUPS * GROUP_SIZE;

  logic [GROUPS-1:0][TOTAL_W-1:0] partial_q;
  logic [TOTAL_W-1:0]             partial_sum;
  logic [TOTAL_W-1:0]             total_q;
  logic [TOTAL_W-1:0]             grant1_q;
  logic [TOTAL_W-1:0]             grant2_q;
  logic [TOTAL_W-1:0]             grant_amount;
  logic [TOTAL_W-1:0]             held_bound;

  logic [GROUPS-1:0][TOTAL_W-1:0] partial_d;
  logic [PADDED-1:0][COST_W-1:0]  held_padded;

  assign held_padded = (PADDED * COST_W)'(held_q);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      partial_d[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        partial_d[g] = partial_d[g] + TOTAL_W'(held_padded[g*GROUP_SIZE+k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else begin
      partial_q <= partial_d;
    end
  end

  always_comb begin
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

  logic [LEVEL_W-1:0]  level;
  logic [BUDGET_W-1:0] budget_acked;
  logic [BUDGET_W-1:0] budget_in_force;
  logic                cut;
  logic                deciding;

  lhs_pwr_budget u_budget (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pwr_req_i         (pwr_req_i),
    .pwr_level_i       (pwr_level_i),
    .pwr_ack_o         (pwr_ack_o),
    .level_budget_i    (tables_i.level_budget),
    .cap_i             (tables_i.cap),
    .held_bound_i      (held_bound),
    .hold_i            (commit_apply || (settle_q != '0)),
    .level_o           (level),
    .budget_acked_o    (budget_acked),
    .budget_in_force_o (budget_in_force),
    .cut_o             (cut),
    .deciding_o        (deciding)
  );

  // ===========================================================================
  // Headroom and ramp allowance
  // ===========================================================================

  logic signed [ROOM_W-1:0] room_base_q;
  logic signed [ROOM_W-1:0] room;
  logic [TOTAL_W-1:0]       room_free;
  logic [7:0]               window_q;
  logic [COST_W-1:0]        allow_q;
  logic [COST_W-1:0]        ramp_left;
  logic [COST_W-1:0]        draw_amount;

  assign room       = room_base_q - ROOM_W'(signed'({1'b0, grant1_q}));
  assign room_free  = (room > 0) ? TOTAL_W'(room) : '0;
  assign ramp_left  = (window_q == '0) ? COST_W'(tables_i.ramp_step) : allow_q;

  function automatic logic fits(input logic [COST_W-1:0] amount,
                                input logic [TOTAL_W-1:0] free);
    return TOTAL_W'(amount) <= free;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q     <= '0;
      grant1_q    <= '0;
      grant2_q    <= '0;
      room_base_q <= '0;
      window_q    <= '0;
      allow_q     <= '0;
    end else begin
      total_q     <= partial_sum;
      grant1_q    <= grant_amount;
      grant2_q    <= grant1_q;
      room_base_q <= ROOM_W'(signed'({1'b0, budget_in_force})) -
                     ROOM_W'(signed'({1'b0, partial_sum})) -
                     ROOM_W'(signed'({1'b0, grant1_q}));
      window_q    <= window_q + 8'd1;
      allow_q     <= ramp_left - draw_amount;
    end
  end

  // ===========================================================================
  // Commit control
  // ===========================================================================

  logic [2:0]          commit_age_q;
  logic [2:0]          shadow_age_q;
  lhs_tables_t         shadow_last_q;
  logic [BUDGET_W-1:0] shadow_budget;
  logic                stop;

  assign shadow_budget = (shadow_i.level_budget[level] < shadow_i.cap) ?
                         shadow_i.level_budget[level] : shadow_i.cap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_age_q  <= '0;
      shadow_age_q  <= '0;
      shadow_last_q <= '0;
      settle_q      <= '0;
    end else begin
      if (!commit_pending_i) begin
        commit_age_q <= '0;
      end else if (commit_age_q != 3'(COMMIT_LAG)) begin
        commit_age_q <= commit_age_q + 3'd1;
      end
      shadow_last_q <= shadow_i;
      if (shadow_i != shadow_last_q) begin
        shadow_age_q <= '0;
      end else if (shadow_age_q != 3'(COMMIT_LAG)) begin
        shadow_age_q <= shadow_age_q + 3'd1;
      end
      if (commit_apply) begin
        settle_q <= SETTLE_W'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
    end
  end

  // Grants also wait while a budget request is being decided
  assign stop = cut || deciding || commit_pending_i || (settle_q != '0);

  // ===========================================================================
  // Solver
  // ===========================================================================

  solve_mode_e                     solve_mode;
  logic [TOTAL_W-1:0]              solve_target;
  logic [NUM_SESS-1:0][COST_W-1:0] solve_now;
  logic [NUM_SESS-1:0][COST_W-1:0] solve_low;
  logic                            solve_valid;
  logic [MODE_W-1:0]               solve_mode_out;
  logic [TOTAL_W-1:0]              solve_total;
  logic [NUM_SESS-1:0]             solve_throttle;
  logic [NUM_SESS-1:0]             solve_pause;
  logic                            reserve_any;
  logic                            reserve_session;
  logic [COST_W-1:0]               reserve_cost;

  always_comb begin
    solve_mode   = SOLVE_NONE;
    solve_target = '0;
    if (cut) begin
      solve_mode   = SOLVE_CUT;
      solve_target = TOTAL_W'(budget_in_force);
    end else if (commit_pending_i) begin
      solve_mode   = SOLVE_COMMIT;
      solve_target = TOTAL_W'(shadow_budget);
    end else if (reserve_any) begin
      solve_mode   = SOLVE_RESERVE;
      solve_target = TOTAL_W'(budget_in_force) - TOTAL_W'(reserve_cost);
    end

    for (int s = 0; s < NUM_SESS; s++) begin
      if (solve_mode == SOLVE_COMMIT) begin
        solve_now[s] = (held_q[s] != '0) ? shadow_now[s] : '0;
        solve_low[s] = (held_q[s] != '0) ? shadow_slow[s] : '0;
      end else begin
        solve_now[s] = held_q[s];
        solve_low[s] = (started_q[s] && !paused_q[s]) ? price_slow[s] : held_q[s];
      end
    end
  end

  lhs_pwr_solve #(
    .NUM_SESS (NUM_SESS),
    .MODE_W   (MODE_W)
  ) u_solve (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       ((solve_mode != SOLVE_NONE) && ((~slow_valid & live_q) == '0)),
    .mode_i        (solve_mode),
    .allow_pause_i (solve_mode != SOLVE_RESERVE),
    .target_i      (solve_target),
    .now_i         (solve_now),
    .low_i         (solve_low),
    .older_i       (older_q),
    .valid_o       (solve_valid),
    .mode_o        (solve_mode_out),
    .total_now_o   (solve_total),
    .throttle_o    (solve_throttle),
    .pause_o       (solve_pause)
  );

  logic solve_current;

  assign solve_current = solve_valid && (solve_mode_out == solve_mode);

  assign commit_apply = commit_pending_i && !cut && (settle_q == '0) &&
                        (commit_age_q == 3'(COMMIT_LAG)) && (shadow_age_q == 3'(COMMIT_LAG)) &&
                        solve_current && (solve_mode == SOLVE_COMMIT) && (&shadow_valid) &&
                        (solve_total <= TOTAL_W'(shadow_budget));

  // ===========================================================================
  // Reservations
  // ===========================================================================

  logic [NUM_SESS-1:0] session_reserve;
  logic [NUM_SESS-1:0] session_reserve_pick;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      session_reserve[s] = live_q[s] && paused_q[s] && price_valid[s] &&
                           (pause_wait_q[s] >= cfg_i.wait_bound) &&
                           (price_slow[s] <= COST_W'(tables_i.ramp_step)) &&
                           (price_slow[s] <= COST_W'(budget_in_force));
    end
    for (int s = 0; s < NUM_SESS; s++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < NUM_SESS; j++) begin
        beaten = beaten | (session_reserve[j] & older_q[j][s]);
      end
      session_reserve_pick[s] = session_reserve[s] & ~beaten;
    end
    reserve_cost = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      reserve_cost = reserve_cost | (session_reserve_pick[s] ? price_slow[s] : '0);
    end
    reserve_session = |session_reserve;
    if (!reserve_session) begin
      reserve_cost = reserve_cost_i;
    end
    reserve_any = reserve_session ||
                  (reserve_valid_i && (TOTAL_W'(reserve_cost_i) <= TOTAL_W'(budget_in_force)));
  end

  // ===========================================================================
  // Grant requests
  // ===========================================================================

  logic [NUM_SESS-1:0]             start_req;
  logic [NUM_SESS-1:0]             resume_req;
  logic [NUM_SESS-1:0]             rebook_req;
  logic [NUM_SESS-1:0]             raise_req;
  logic [NUM_SESS-1:0][COST_W-1:0] raise_amount;
  logic                            admit_fit;
  logic                            admit_reserved;
  logic                            admit_other;
  logic [NUM_SESS-1:0]             grant_start;
  logic [NUM_SESS-1:0]             grant_raise;
  logic                            grant_admit;
  logic [NUM_SESS-1:0]             offer_part_hot;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      raise_amount[s] = (price_next[s] > held_q[s]) ? price_next[s] - held_q[s] : '0;

      start_req[s]  = live_q[s] && !started_q[s] && !paused_q[s] && iso_seen_q[s] &&
                      rate_ready_i[s] && (held_q[s] <= ramp_left);
      resume_req[s] = live_q[s] && started_q[s] && paused_q[s] && !outstanding_q[s] &&
                      rate_ready_i[s] && price_valid[s] && (price_slow[s] <= ramp_left) &&
                      fits(price_slow[s], room_free);
      rebook_req[s] = live_q[s] && !started_q[s] && paused_q[s] && price_valid[s] &&
                      fits(price_slow[s], room_free);
      raise_req[s]  = live_q[s] && started_q[s] && confirmed_q[s] && !paused_q[s] &&
                      !outstanding_q[s] && !reprice_q[s] && price_valid[s] &&
                      (div_q[s] > target_q[s]) && rate_ready_i[s] &&
                      (raise_amount[s] <= ramp_left) && fits(raise_amount[s], room_free);
      offer_part_hot[s] = (offer_cmd_i.part == PART_W'(s));
    end

    admit_fit      = offer_valid_i && fits(offer_cost_i, room_free) &&
                     ((offer_part_hot & live_q) == '0) && (offer_part_hot != '0);
    admit_reserved = admit_fit && offer_reserved_i;
    admit_other    = admit_fit && !offer_reserved_i;
  end

  lhs_pwr_grant #(
    .NUM_SESS (NUM_SESS)
  ) u_grant (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .stop_i            (stop),
    .reserve_i         (reserve_any),
    .reserve_session_i (reserve_session),
    .older_i           (older_q),
    .start_i           (start_req | resume_req | rebook_req),
    .raise_i           (raise_req),
    .admit_reserved_i  (admit_reserved),
    .admit_other_i     (admit_other),
    .start_o           (grant_start),
    .raise_o           (grant_raise),
    .admit_o           (grant_admit)
  );

  always_comb begin
    grant_amount = '0;
    draw_amount  = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (grant_start[s] && !started_q[s] && !paused_q[s]) begin
        draw_amount = held_q[s];
      end
      if (grant_start[s] && paused_q[s]) begin
        grant_amount = TOTAL_W'(price_slow[s]);
      end
      if (grant_start[s] && started_q[s] && paused_q[s]) begin
        draw_amount = price_slow[s];
      end
      if (grant_raise[s]) begin
        grant_amount = TOTAL_W'(raise_amount[s]);
        draw_amount  = raise_amount[s];
      end
    end
    if (grant_admit) begin
      grant_amount = TOTAL_W'(offer_cost_i);
    end
  end

  // ===========================================================================
  // Throttles and pauses from the solver
  // ===========================================================================

  logic [NUM_SESS-1:0] send_throttle;
  logic [NUM_SESS-1:0] send_pause;
  logic [NUM_SESS-1:0] release_early;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      logic slowing;
      slowing = outstanding_q[s] && (kind_q[s] == KIND_THROTTLE || kind_q[s] == KIND_PAUSE);

      send_pause[s]    = solve_current && solve_pause[s] && live_q[s] && started_q[s] &&
                         !paused_q[s] && rate_ready_i[s] &&
                         !(outstanding_q[s] && kind_q[s] == KIND_PAUSE);
      send_throttle[s] = solve_current && solve_throttle[s] && !solve_pause[s] && live_q[s] &&
                         started_q[s] && !paused_q[s] && (div_q[s] != DIV_SLOW) &&
                         rate_ready_i[s] && !slowing;
      release_early[s] = solve_current && solve_pause[s] && live_q[s] && !started_q[s] &&
                         !paused_q[s];
    end
  end

  // ===========================================================================
  // Session updates
  // ===========================================================================

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      rate_msg_t msg;
      logic      admit_here;
      logic      send;

      live_d[s]        = live_q[s];
      started_d[s]     = started_q[s];
      confirmed_d[s]   = confirmed_q[s];
      iso_seen_d[s]    = iso_seen_q[s];
      paused_d[s]      = paused_q[s];
      loaded_d[s]      = loaded_q[s];
      reprice_d[s]     = reprice_q[s];
      outstanding_d[s] = outstanding_q[s];
      kind_d[s]        = kind_q[s];
      seq_d[s]         = seq_q[s];
      epoch_d[s]       = epoch_q[s];
      mode_d[s]        = mode_q[s];
      target_d[s]      = target_q[s];
      div_d[s]         = div_q[s];
      held_d[s]        = held_q[s];
      pause_wait_d[s]  = '0;

      // Outgoing message
      msg              = '0;
      msg.seq          = seq_q[s] + SEQ_W'(1);
      msg.epoch        = epoch_q[s];
      msg.rate.div     = DIV_SLOW;
      send             = 1'b0;

      admit_here = grant_admit && offer_part_hot[s];

      if (admit_here) begin
        live_d[s]        = 1'b1;
        started_d[s]     = 1'b0;
        confirmed_d[s]   = 1'b0;
        iso_seen_d[s]    = 1'b0;
        paused_d[s]      = 1'b0;
        loaded_d[s]      = 1'b0;
        reprice_d[s]     = 1'b0;
        outstanding_d[s] = 1'b0;
        kind_d[s]        = KIND_START;
        seq_d[s]         = '1;
        epoch_d[s]       = '0;
        mode_d[s]        = offer_cmd_i.mode;
        target_d[s]      = (offer_cmd_i.target_div < DIV_FAST) ? DIV_FAST :
                           (offer_cmd_i.target_div > DIV_SLOW) ? DIV_SLOW : offer_cmd_i.target_div;
        div_d[s]         = DIV_SLOW;
        held_d[s]        = offer_cost_i;
      end else if (live_q[s]) begin
        // Repricing under the committed tables
        if (commit_apply) begin
          held_d[s] = (held_q[s] != '0) ? shadow_now[s] : '0;
        end

        // Confirmation of the newest rate change
        if (rate_done_i[s] && outstanding_q[s] && rate_done_msg_i[s].seq == seq_q[s]) begin
          outstanding_d[s] = 1'b0;
          if (!rate_done_msg_i[s].no_effect) begin
            unique case (kind_q[s])
              KIND_START: begin
                confirmed_d[s] = 1'b1;
              end
              KIND_THROTTLE: begin
                div_d[s]     = DIV_SLOW;
                reprice_d[s] = 1'b1;
              end
              KIND_PAUSE: begin
                paused_d[s] = 1'b1;
                held_d[s]   = '0;
                div_d[s]    = DIV_SLOW;
              end
              KIND_RESUME, KIND_RAISE: begin
              end
              default: begin
              end
            endcase
          end
        end

        if (loaded_i[s]) begin
          loaded_d[s]  = 1'b1;
          reprice_d[s] = 1'b1;
        end

        // Lower the holding to the price at the covered divider
        if (reprice_q[s] && price_valid[s] && !commit_apply && !loaded_i[s] &&
            div_d[s] == div_q[s]) begin
          reprice_d[s] = 1'b0;
          if (price_now[s] < held_d[s]) begin
            held_d[s] = price_now[s];
          end
        end

        if (iso_ready_i[s]) begin
          iso_seen_d[s] = 1'b1;
        end

        // Grants
        if (grant_start[s]) begin
          if (!started_q[s] && !paused_q[s]) begin
            started_d[s]     = 1'b1;
            msg.start        = 1'b1;
            send             = 1'b1;
            kind_d[s]        = KIND_START;
          end else if (!started_q[s]) begin
            paused_d[s] = 1'b0;
            held_d[s]   = price_slow[s];
          end else begin
            paused_d[s] = 1'b0;
            held_d[s]   = price_slow[s];
            div_d[s]    = DIV_SLOW;
            send        = 1'b1;
            kind_d[s]   = KIND_RESUME;
          end
        end
        if (grant_raise[s]) begin
          div_d[s]      = div_q[s] - DIV_W'(1);
          msg.rate.div  = div_q[s] - DIV_W'(1);
          send          = 1'b1;
          kind_d[s]     = KIND_RAISE;
          if (price_next[s] > held_d[s]) begin
            held_d[s] = price_next[s];
          end
        end

        // Cuts and reservations
        if (send_pause[s]) begin
          msg.rate.pause = 1'b1;
          send           = 1'b1;
          kind_d[s]      = KIND_PAUSE;
        end else if (send_throttle[s]) begin
          send      = 1'b1;
          kind_d[s] = KIND_THROTTLE;
        end
        if (release_early[s]) begin
          paused_d[s] = 1'b1;
          held_d[s]   = '0;
        end

        if (send) begin
          seq_d[s]         = msg.seq;
          outstanding_d[s] = 1'b1;
        end

        // A stall releases every token at once
        if (stall_i[s]) begin
          paused_d[s]      = 1'b1;
          held_d[s]        = '0;
          div_d[s]         = DIV_SLOW;
          epoch_d[s]       = stall_epoch_i[s];
          outstanding_d[s] = 1'b0;
          reprice_d[s]     = 1'b0;
        end

        if (paused_q[s]) begin
          pause_wait_d[s] = (pause_wait_q[s] >= cfg_i.wait_bound) ? pause_wait_q[s] :
                            pause_wait_q[s] + WAIT_BOUND_W'(1);
        end
      end

      if (end_i[s]) begin
        live_d[s]        = 1'b0;
        started_d[s]     = 1'b0;
        confirmed_d[s]   = 1'b0;
        paused_d[s]      = 1'b0;
        outstanding_d[s] = 1'b0;
        reprice_d[s]     = 1'b0;
        held_d[s]        = '0;
        div_d[s]         = DIV_SLOW;
      end

      rate_req_o[s] = send && !end_i[s];
      rate_msg_o[s] = msg;
    end
  end

  // Admission order
  always_comb begin
    older_d = older_q;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (grant_admit && offer_part_hot[s]) begin
        for (int j = 0; j < NUM_SESS; j++) begin
          older_d[j][s] = (j != s);
          older_d[s][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      started_q     <= '0;
      confirmed_q   <= '0;
      iso_seen_q    <= '0;
      paused_q      <= '0;
      loaded_q      <= '0;
      reprice_q     <= '0;
      outstanding_q <= '0;
      kind_q        <= {NUM_SESS{KIND_START}};
      seq_q         <= '0;
      epoch_q       <= '0;
      mode_q        <= {NUM_SESS{TOGGLE_PLAIN}};
      target_q      <= '0;
      div_q         <= {NUM_SESS{DIV_SLOW}};
      held_q        <= '0;
      pause_wait_q  <= '0;
      older_q       <= '0;
    end else begin
      live_q        <= live_d;
      started_q     <= started_d;
      confirmed_q   <= confirmed_d;
      iso_seen_q    <= iso_seen_d;
      paused_q      <= paused_d;
      loaded_q      <= loaded_d;
      reprice_q     <= reprice_d;
      outstanding_q <= outstanding_d;
      kind_q        <= kind_d;
      seq_q         <= seq_d;
      epoch_q       <= epoch_d;
      mode_q        <= mode_d;
      target_q      <= target_d;
      div_q         <= div_d;
      held_q        <= held_d;
      pause_wait_q  <= pause_wait_d;
      older_q       <= older_d;
    end
  end

  // ===========================================================================
  // Admission output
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
  assign held_tokens_o     = held_q;

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.enable, cfg_i.cgroup, cfg_i.ring_base, cfg_i.ring_size,
                        cfg_i.ring_tail};

  assign pwr_status_o.level           = level;
  assign pwr_status_o.cut_active      = cut;
  assign pwr_status_o.reserve_active  = reserve_any;
  assign pwr_status_o.grants_stopped  = stop;
  assign pwr_status_o.budget_acked    = budget_acked;
  assign pwr_status_o.budget_in_force = budget_in_force;
  assign pwr_status_o.held_total      = total_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [TOTAL_W-1:0] held_exact;
  logic [TOTAL_W-1:0] commit_exact;

  always_comb begin
    held_exact   = '0;
    commit_exact = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      held_exact   = held_exact + TOTAL_W'(held_q[s]);
      commit_exact = commit_exact + TOTAL_W'((held_q[s] != '0) ? shadow_now[s] : '0);
    end
  end

  `LHS_ASSERT_I(a_held_within_acked, held_exact <= TOTAL_W'(budget_acked), clk_i, rst_ni)
  `LHS_ASSERT_I(a_grant_within_budget,
                (held_exact + grant_amount) <= TOTAL_W'(budget_in_force) || grant_amount == '0,
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_grant_within_ramp, draw_amount <= ramp_left, clk_i, rst_ni)
  logic [2*NUM_SESS:0] grants;

  assign grants = {grant_start, grant_raise, grant_admit};

  `LHS_ASSERT_I(a_one_grant, (grants & (grants - 1'b1)) == '0, clk_i, rst_ni)
  `LHS_ASSERT_I(a_req_when_ready, (rate_req_o & ~rate_ready_i) == '0, clk_i, rst_ni)
  `LHS_ASSERT_I(a_take_on_offer, !offer_take_o || offer_valid_i, clk_i, rst_ni)
  `LHS_ASSERT_I(a_commit_fits,
                !commit_apply || commit_exact <= TOTAL_W'(shadow_budget),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_bound_covers_held, (settle_q != '0) || held_exact <= held_bound, clk_i, rst_ni)
  `LHS_ASSERT_I(a_no_grant_in_cut, !cut || (grant_amount == '0 && draw_amount == '0), clk_i, rst_ni)

endmodule

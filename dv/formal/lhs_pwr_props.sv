// =============================================================================
// lhs_pwr_props.sv
// Token manager properties seen at its ports
// =============================================================================

module lhs_pwr_props
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS    = NUM_PART,
  parameter int unsigned RAMP_WINDOW = lhs_pkg::RAMP_WINDOW
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // Power controller
  input  logic [LEVEL_W-1:0]              pwr_level_i,
  input  logic                            pwr_ack_o,

  // Registers
  input  lhs_tables_t                     tables_i,
  input  logic                            commit_apply_o,
  input  logic [BUDGET_W-1:0]             budget_in_force_o,

  // Session table
  input  logic                            admit_o,
  input  logic [PART_W-1:0]               admit_part_o,
  input  lhs_cmd_t                        admit_cmd_o,
  input  logic [NUM_SESS-1:0]             rate_req_o,
  input  rate_msg_t [NUM_SESS-1:0]        rate_msg_o,
  input  logic [NUM_SESS-1:0]             loaded_i,
  input  logic [NUM_SESS-1:0]             rate_done_i,
  input  rate_msg_t [NUM_SESS-1:0]        rate_done_msg_i,
  input  logic [NUM_SESS-1:0]             stall_i,
  input  logic [NUM_SESS-1:0]             end_i,
  input  logic [NUM_SESS-1:0][COST_W-1:0] held_tokens_o
`ifdef FORMAL
  ,
  // Start of the ramp window that the proof checks, chosen by the solver
  input  logic                            window_start_i
`endif
);

  localparam int unsigned PRODUCT_W = BASE_W + FACTOR_W + RATE_W;
  localparam int unsigned COUNT_W   = $clog2(RAMP_WINDOW + 1);

  localparam logic [DIV_W-1:0] DIV_SLOW = DIV_W'(DIV_MAX);

  // ===========================================================================
  // Prices and budgets
  // ===========================================================================

  // Until the first load is complete a session is priced at no less than
  // LOC plain
  function automatic logic [COST_W-1:0] price_of(
      input lhs_tables_t        tables,
      input logic [BASE_W-1:0]  base,
      input launch_e            launch,
      input toggle_mode_e       mode,
      input logic               loaded,
      input logic [DIV_W-1:0]   div);
    logic [FACTOR_W-1:0]  factor;
    logic [FACTOR_W-1:0]  flush;
    logic [PRODUCT_W-1:0] product;
    factor  = tables.factor[launch][mode];
    flush   = tables.factor[LAUNCH_LOC][TOGGLE_PLAIN];
    if (!loaded && flush > factor) begin
      factor = flush;
    end
    product = PRODUCT_W'(base) * PRODUCT_W'(factor) * PRODUCT_W'(rate_of(div));
    return COST_W'((product + PRODUCT_W'(127)) >> 7);
  endfunction

  // A memory session costs ceil(mbase x rate(d) / 16), with no flush factor
  function automatic logic [COST_W-1:0] memory_price_of(
      input logic [BASE_W-1:0]  mbase,
      input logic [DIV_W-1:0]   div);
    logic [PRODUCT_W-1:0] product;
    product = PRODUCT_W'(mbase) * PRODUCT_W'(rate_of(div));
    return COST_W'((product + PRODUCT_W'(15)) >> 4);
  endfunction

  function automatic logic [TOTAL_W-1:0] budget_of(
      input lhs_tables_t        tables,
      input logic [LEVEL_W-1:0] level);
    return TOTAL_W'((tables.level_budget[level] < tables.cap) ?
                    tables.level_budget[level] : tables.cap);
  endfunction

  // ===========================================================================
  // Held total and acknowledged budget
  // ===========================================================================

  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] total_q;
  logic [TOTAL_W-1:0] rise_sum;
  logic [NUM_SESS-1:0][COST_W-1:0] held_q;

  always_comb begin
    total    = '0;
    rise_sum = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      total = total + TOTAL_W'(held_tokens_o[s]);
      if (held_tokens_o[s] > held_q[s]) begin
        rise_sum = rise_sum + TOTAL_W'(held_tokens_o[s] - held_q[s]);
      end
    end
  end

  // The acknowledge has no reset in the design, so its history has none
  // either. A high left over from before a reset is then no new rise.
  logic               ack_q;
  logic               ack_rise;
  logic [LEVEL_W-1:0] acked_level_q;
  logic [LEVEL_W-1:0] acked_level;
  logic [TOTAL_W-1:0] acked_budget;
  logic [TOTAL_W-1:0] request_budget;

  always_ff @(posedge clk_i) begin
    ack_q <= pwr_ack_o;
  end

  assign ack_rise       = pwr_ack_o && !ack_q;
  assign acked_level    = ack_rise ? pwr_level_i : acked_level_q;
  assign acked_budget   = budget_of(tables_i, acked_level);
  assign request_budget = budget_of(tables_i, pwr_level_i);

  // Previous cycle
  logic                commit_q;
  logic [TOTAL_W-1:0]  in_force_q;
  logic                past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_level_q <= '0;
      held_q        <= '0;
      total_q       <= '0;
      commit_q      <= 1'b0;
      in_force_q    <= '0;
      past_valid_q  <= 1'b0;
    end else begin
      acked_level_q <= acked_level;
      held_q        <= held_tokens_o;
      total_q       <= total;
      commit_q      <= commit_apply_o;
      in_force_q    <= TOTAL_W'(budget_in_force_o);
      past_valid_q  <= 1'b1;
    end
  end

  // ===========================================================================
  // Session view
  // ===========================================================================

  logic         [NUM_SESS-1:0]            live_q;
  logic         [NUM_SESS-1:0]            loaded_q;
  sess_kind_e   [NUM_SESS-1:0]            kind_q;
  toggle_mode_e [NUM_SESS-1:0]            mode_q;
  launch_e      [NUM_SESS-1:0]            launch_q;
  logic         [NUM_SESS-1:0][DIV_W-1:0] covered_q;
  logic         [NUM_SESS-1:0]            waiting_q;
  logic         [NUM_SESS-1:0]            waiting_slow_q;
  logic         [NUM_SESS-1:0][SEQ_W-1:0] seq_q;
  logic         [NUM_SESS-1:0]            applied_q;

  logic         [NUM_SESS-1:0]            admit_now;
  logic         [NUM_SESS-1:0]            live_now;
  logic         [NUM_SESS-1:0]            loaded_now;
  sess_kind_e   [NUM_SESS-1:0]            kind_now;
  toggle_mode_e [NUM_SESS-1:0]            mode_now;
  launch_e      [NUM_SESS-1:0]            launch_now;
  logic         [NUM_SESS-1:0][DIV_W-1:0] covered_now;
  logic         [NUM_SESS-1:0]            confirm;
  logic         [NUM_SESS-1:0]            raise;
  logic         [NUM_SESS-1:0][COST_W-1:0] price;

  // The admission shows one cycle after the grant, together with its holding
  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      admit_now[s]   = admit_o && (admit_part_o == PART_W'(s));
      live_now[s]    = admit_now[s] || live_q[s];
      loaded_now[s]  = !admit_now[s] && loaded_q[s];
      kind_now[s]    = admit_now[s] ? admit_cmd_o.kind : kind_q[s];
      mode_now[s]    = admit_now[s] ? admit_cmd_o.mode : mode_q[s];
      launch_now[s]  = admit_now[s] ? admit_cmd_o.launch : launch_q[s];
      covered_now[s] = admit_now[s] ? DIV_SLOW : covered_q[s];
      confirm[s]     = rate_done_i[s] && waiting_q[s] && !admit_now[s] &&
                       (rate_done_msg_i[s].seq == seq_q[s]) && !rate_done_msg_i[s].no_effect;
      raise[s]       = rate_req_o[s] && !rate_msg_o[s].start && !rate_msg_o[s].rate.pause &&
                       (rate_msg_o[s].rate.div != DIV_SLOW);
      price[s]       = (kind_now[s] == KIND_MEMORY) ?
                       memory_price_of(tables_i.mbase[s], covered_now[s]) :
                       price_of(tables_i, tables_i.base[s], launch_now[s], mode_now[s],
                                loaded_now[s], covered_now[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q          <= '0;
      loaded_q        <= '0;
      kind_q          <= {NUM_SESS{KIND_LOGIC}};
      mode_q          <= {NUM_SESS{TOGGLE_PLAIN}};
      launch_q        <= {NUM_SESS{LAUNCH_LOC}};
      covered_q       <= {NUM_SESS{DIV_SLOW}};
      waiting_q       <= '0;
      waiting_slow_q  <= '0;
      seq_q           <= '0;
      applied_q       <= '0;
    end else begin
      for (int s = 0; s < NUM_SESS; s++) begin
        live_q[s]    <= live_now[s];
        loaded_q[s]  <= loaded_now[s] || loaded_i[s];
        kind_q[s]    <= kind_now[s];
        mode_q[s]    <= mode_now[s];
        launch_q[s]  <= launch_now[s];
        covered_q[s] <= covered_now[s];
        if (admit_now[s]) begin
          waiting_q[s]    <= 1'b0;
          applied_q[s]    <= 1'b0;
        end

        // A throttle or pause covers the fast rate until it is confirmed
        if (confirm[s]) begin
          waiting_q[s] <= 1'b0;
          applied_q[s] <= 1'b1;
          if (waiting_slow_q[s]) begin
            covered_q[s] <= DIV_SLOW;
          end
        end
        if (rate_req_o[s]) begin
          waiting_q[s]       <= 1'b1;
          waiting_slow_q[s]  <= rate_msg_o[s].rate.pause || (rate_msg_o[s].rate.div == DIV_SLOW);
          seq_q[s]           <= rate_msg_o[s].seq;
          if (!rate_msg_o[s].rate.pause && rate_msg_o[s].rate.div < covered_now[s]) begin
            covered_q[s] <= rate_msg_o[s].rate.div;
          end
        end

        // A stalled engine takes only messages of its new epoch, so a raise
        // sent in the cycle of the stall is never applied
        if (stall_i[s]) begin
          covered_q[s] <= DIV_SLOW;
        end

        if (end_i[s]) begin
          live_q[s]       <= 1'b0;
          waiting_q[s]    <= 1'b0;
          applied_q[s]    <= 1'b0;
          covered_q[s]    <= DIV_SLOW;
        end
      end
    end
  end

  // ===========================================================================
  // Ramp amounts
  // ===========================================================================

  // A start grant draws the holding, a resume or raise the rise of the
  // holding. Admissions, re-bookings and commits draw nothing. The amount of
  // a grant is known in the cycle after it.
  logic [NUM_SESS-1:0] start_q;
  logic [NUM_SESS-1:0] speed_q;
  logic [TOTAL_W-1:0]  ramp_amount;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      speed_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SESS; s++) begin
        start_q[s] <= rate_req_o[s] && rate_msg_o[s].start;
        speed_q[s] <= rate_req_o[s] && !rate_msg_o[s].start && !rate_msg_o[s].rate.pause;
      end
    end
  end

  always_comb begin
    ramp_amount = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (start_q[s]) begin
        ramp_amount = ramp_amount + TOTAL_W'(held_q[s]);
      end else if (speed_q[s] && held_tokens_o[s] > held_q[s]) begin
        ramp_amount = ramp_amount + TOTAL_W'(held_tokens_o[s] - held_q[s]);
      end
    end
  end

  // The window is checked only while RAMP_STEP has been stable through it
  logic [BUDGET_W-1:0] step_q;
  logic [COUNT_W-1:0]  step_age_q;
  logic                step_stable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q     <= '0;
      step_age_q <= '0;
    end else begin
      step_q <= tables_i.ramp_step;
      if (tables_i.ramp_step != step_q) begin
        step_age_q <= '0;
      end else if (step_age_q != COUNT_W'(RAMP_WINDOW)) begin
        step_age_q <= step_age_q + 1'b1;
      end
    end
  end

  assign step_stable = (step_age_q == COUNT_W'(RAMP_WINDOW)) && (tables_i.ramp_step == step_q);

  logic [TOTAL_W-1:0] window_sum;
  logic               window_open;

`ifdef FORMAL
  // One window, from a start that the solver picks, stands for every window
  logic               track_q;
  logic [COUNT_W-1:0] track_count_q;
  logic [TOTAL_W-1:0] track_sum_q;

  assign window_open = track_q || window_start_i;
  assign window_sum  = (track_q ? track_sum_q : '0) + ramp_amount;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      track_count_q <= '0;
      track_sum_q   <= '0;
    end else if (window_open) begin
      track_count_q <= track_q ? track_count_q + 1'b1 : COUNT_W'(1);
      track_sum_q   <= window_sum;
      track_q       <= !(track_q && track_count_q == COUNT_W'(RAMP_WINDOW - 1));
    end
  end
`else
  // Sum of the amounts of the last RAMP_WINDOW cycles
  logic [RAMP_WINDOW-1:0][TOTAL_W-1:0] amount_q;
  logic [TOTAL_W-1:0]                  sum_q;

  assign window_open = 1'b1;
  assign window_sum  = sum_q + ramp_amount - amount_q[RAMP_WINDOW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amount_q <= '0;
      sum_q    <= '0;
    end else begin
      amount_q <= {amount_q[RAMP_WINDOW-2:0], ramp_amount};
      sum_q    <= window_sum;
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_total_within_acked: assert (total <= acked_budget);
      a_rise_within_force: assert (!past_valid_q || commit_q || rise_sum == '0 ||
                                   total_q + rise_sum <= in_force_q);
      a_ack_fits: assert (!ack_rise || total <= request_budget);
      a_ramp_window: assert (!(window_open && step_stable) ||
                             window_sum <= TOTAL_W'(tables_i.ramp_step));
    end
  end

  for (genvar s = 0; s < NUM_SESS; s++) begin : g_session
    always @(posedge clk_i) begin
      if (rst_ni) begin
        a_all_or_nothing: assert (held_tokens_o[s] == '0 ||
                                  (live_now[s] && held_tokens_o[s] >= price[s]));
        a_raise_confirmed: assert (!raise[s] || (!waiting_q[s] && applied_q[s]));
      end
    end
  end
`else
  a_total_within_acked: assert property (@(posedge clk_i) disable iff (!rst_ni)
    total <= acked_budget)
    else $error("held total %0d above the acknowledged budget %0d", total, acked_budget);

  a_rise_within_force: assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !commit_q && rise_sum != '0 |-> total_q + rise_sum <= in_force_q)
    else $error("grants of %0d over a held total of %0d exceed the budget in force %0d",
                rise_sum, total_q, in_force_q);

  a_ack_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_rise |-> total <= request_budget)
    else $error("acknowledge with a held total of %0d above the new budget %0d",
                total, request_budget);

  a_ramp_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_open && step_stable |-> window_sum <= TOTAL_W'(tables_i.ramp_step))
    else $error("ramp amounts of %0d within %0d cycles exceed RAMP_STEP %0d",
                window_sum, RAMP_WINDOW, tables_i.ramp_step);

  for (genvar s = 0; s < NUM_SESS; s++) begin : g_session
    a_all_or_nothing: assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_tokens_o[s] != '0 |-> live_now[s] && held_tokens_o[s] >= price[s])
      else $error("session %0d holds %0d, its price is %0d", s, held_tokens_o[s], price[s]);

    a_raise_confirmed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      raise[s] |-> !waiting_q[s] && applied_q[s])
      else $error("session %0d raised with a rate change unconfirmed", s);
  end
`endif

endmodule

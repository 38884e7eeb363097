// =============================================================================
// fv_lhs_pwr_unb_sess.sv
// Unbounded harness for session holdings and raises
// =============================================================================

module fv_lhs_pwr_unb_sess
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic            [WAIT_BOUND_W-1:0]   wait_bound,
  input lhs_pwr_prices_t [    NUM_SESS-1:0]   true_prices,
  input lhs_pwr_prices_t [    NUM_SESS-1:0]   prices,
  input logic            [    NUM_SESS-1:0]   slow_valid,
  input logic            [    NUM_SESS-1:0]   rate_valid,
  input logic            [    NUM_SESS-1:0]   price_write,
  input lhs_pwr_prices_t [    NUM_SESS-1:0]   shadow_prices,
  input logic                                 commit_apply,
  input logic signed     [     TOTAL_W+1:0]   room,
  input logic                                 room_busy,
  input logic signed     [      COST_W+1:0]   allow,
  input logic                                 allow_busy,
  input logic            [    NUM_SESS-1:0]   grant_start,
  input logic            [    NUM_SESS-1:0]   grant_raise,
  input logic            [    NUM_SESS-1:0]   admit,
  input sess_kind_e                           admit_kind,
  input toggle_mode_e                         admit_mode,
  input launch_e                              admit_launch,
  input logic            [       DIV_W-1:0]   admit_target,
  input logic            [      COST_W-1:0]   admit_cost,
  input logic                                 solve_current,
  input logic            [    NUM_SESS-1:0]   solve_throttle,
  input logic            [    NUM_SESS-1:0]   solve_pause,
  input logic            [    NUM_SESS-1:0]   rate_ready,
  input logic            [    NUM_SESS-1:0]   iso_ready,
  input logic            [    NUM_SESS-1:0]   loaded,
  input logic            [    NUM_SESS-1:0]   rate_done,
  input rate_msg_t       [    NUM_SESS-1:0]   rate_done_msg,
  input logic            [    NUM_SESS-1:0]   stall,
  input logic            [    NUM_SESS-1:0][SEQ_W-1:0] stall_epoch,
  input logic            [    NUM_SESS-1:0]   sess_end
);

  localparam logic [DIV_W-1:0] DIV_SLOW = DIV_W'(DIV_MAX);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic         [NUM_SESS-1:0]               start_req;
  logic         [NUM_SESS-1:0]               raise_req;
  logic         [NUM_SESS-1:0][  COST_W-1:0] raise_amount;
  logic         [NUM_SESS-1:0]               rate_req;
  rate_msg_t    [NUM_SESS-1:0]               rate_msg;
  logic         [NUM_SESS-1:0]               live;
  logic         [NUM_SESS-1:0]               started;
  logic         [NUM_SESS-1:0]               confirmed;
  logic         [NUM_SESS-1:0]               paused;
  logic         [NUM_SESS-1:0]               outstanding;
  logic         [NUM_SESS-1:0]               waited;
  sess_kind_e   [NUM_SESS-1:0]               sess_kind;
  toggle_mode_e [NUM_SESS-1:0]               mode;
  launch_e      [NUM_SESS-1:0]               launch;
  logic         [NUM_SESS-1:0]               loaded_key;
  logic         [NUM_SESS-1:0][   DIV_W-1:0] div;
  logic         [NUM_SESS-1:0][  COST_W-1:0] held;
  logic         [NUM_SESS-1:0][NUM_SESS-1:0] older;

  lhs_pwr_sess #(
    .NUM_SESS(NUM_SESS)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .wait_bound_i    (wait_bound),
    .prices_i        (prices),
    .slow_valid_i    (slow_valid),
    .rate_valid_i    (rate_valid),
    .price_write_i   (price_write),
    .shadow_prices_i (shadow_prices),
    .commit_apply_i  (commit_apply),
    .room_i          (room),
    .room_busy_i     (room_busy),
    .allow_i         (allow),
    .allow_busy_i    (allow_busy),
    .start_req_o     (start_req),
    .raise_req_o     (raise_req),
    .raise_amount_o  (raise_amount),
    .grant_start_i   (grant_start),
    .grant_raise_i   (grant_raise),
    .admit_i         (admit),
    .admit_kind_i    (admit_kind),
    .admit_mode_i    (admit_mode),
    .admit_launch_i  (admit_launch),
    .admit_target_i  (admit_target),
    .admit_cost_i    (admit_cost),
    .solve_current_i (solve_current),
    .solve_throttle_i(solve_throttle),
    .solve_pause_i   (solve_pause),
    .rate_req_o      (rate_req),
    .rate_msg_o      (rate_msg),
    .rate_ready_i    (rate_ready),
    .iso_ready_i     (iso_ready),
    .loaded_i        (loaded),
    .rate_done_i     (rate_done),
    .rate_done_msg_i (rate_done_msg),
    .stall_i         (stall),
    .stall_epoch_i   (stall_epoch),
    .end_i           (sess_end),
    .live_o          (live),
    .started_o       (started),
    .confirmed_o     (confirmed),
    .paused_o        (paused),
    .outstanding_o   (outstanding),
    .waited_o        (waited),
    .sess_kind_o     (sess_kind),
    .mode_o          (mode),
    .launch_o        (launch),
    .loaded_o        (loaded_key),
    .div_o           (div),
    .held_o          (held),
    .older_o         (older)
  );

  // ===========================================================================
  // Prices
  // ===========================================================================

  // true_prices are a session's prices under the tables in force at its
  // present key (section 8.1), slow at divider 16, now at the covered divider
  // and next one step faster. They change only with the key or the tables.
  logic                               first_q = 1'b1;
  lhs_pwr_prices_t [NUM_SESS-1:0]     true_q;
  lhs_pwr_prices_t [NUM_SESS-1:0]     shadow_q;
  logic            [NUM_SESS-1:0]     admit_q;
  logic            [  COST_W-1:0]     admit_cost_q;
  logic                               commit_q;
  logic            [NUM_SESS-1:0]     loaded_key_q;
  logic            [NUM_SESS-1:0][DIV_W-1:0] div_q;

  always @(posedge clk) begin
    first_q      <= 1'b0;
    true_q       <= true_prices;
    shadow_q     <= shadow_prices;
    admit_q      <= admit;
    admit_cost_q <= admit_cost;
    commit_q     <= commit_apply;
    loaded_key_q <= loaded_key;
    div_q        <= div;
  end

  always @(posedge clk) begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end

    for (int s = 0; s < NUM_SESS; s++) begin
      lhs_pwr_prices_t base;
      logic [COST_W-1:0] base_now;

      // Price order of the dividers
      assume (true_prices[s].slow <= true_prices[s].now);
      assume (true_prices[s].now <= true_prices[s].next);
      assume (div[s] != DIV_SLOW || true_prices[s].now == true_prices[s].slow);
      assume (shadow_prices[s].slow <= shadow_prices[s].now);
      assume (shadow_prices[s].now <= shadow_prices[s].next);

      // Tables of the last edge, then the key change of that edge. The
      // covered divider only returns to 16 or steps one faster (TOK-4), and
      // a complete load can only lower the factor (TOK-2).
      base     = commit_q ? shadow_q[s] : true_q[s];
      base_now = (div[s] == div_q[s]) ? base.now : (div[s] == DIV_SLOW) ? base.slow : base.next;
      if (!first_q && rst_n) begin
        if (admit_q[s]) begin
          assume (true_prices[s].slow == admit_cost_q);
          assume (true_prices[s].now == admit_cost_q);
        end else if (loaded_key[s] != loaded_key_q[s]) begin
          assume (true_prices[s].slow <= base.slow);
          assume (true_prices[s].now <= base_now);
        end else begin
          assume (true_prices[s].slow == base.slow);
          assume (true_prices[s].now == base_now);
        end
      end

      // The pricing unit shows a price only once it is that of the key
      assume (!slow_valid[s] || (live[s] && prices[s].slow == true_prices[s].slow));
      assume (!rate_valid[s] || (slow_valid[s] && prices[s].now == true_prices[s].now &&
                                 prices[s].next == true_prices[s].next));
    end
  end

  // ===========================================================================
  // Grants, admissions and engines
  // ===========================================================================

  logic [3*NUM_SESS-1:0] grants;

  assign grants = {grant_start, grant_raise, admit};

  always @(posedge clk) begin
    // One grant or admission per cycle, on a request, and none while a
    // commit is applied (TOK-17, TOK-18)
    assume ((grants & (grants - 1'b1)) == '0);
    assume ((grant_start & ~start_req) == '0);
    assume ((grant_raise & ~raise_req) == '0);
    assume ((admit & live) == '0);
    assume (!commit_apply || grants == '0);

    // An engine reports a complete load or a stall only after its start
    // grant (TOK-21)
    assume (((loaded | stall) & ~started) == '0);
  end

  // ===========================================================================
  // Rate messages seen at the ports
  // ===========================================================================

  logic [NUM_SESS-1:0]            waiting_q;
  logic [NUM_SESS-1:0]            applied_q;
  logic [NUM_SESS-1:0][SEQ_W-1:0] sent_seq_q;
  logic [NUM_SESS-1:0]            confirm;
  logic [NUM_SESS-1:0]            raise;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      confirm[s] = rate_done[s] && waiting_q[s] && !admit[s] &&
                   (rate_done_msg[s].seq == sent_seq_q[s]) && !rate_done_msg[s].no_effect;
      raise[s]   = rate_req[s] && !rate_msg[s].start && !rate_msg[s].rate.pause &&
                   (rate_msg[s].rate.div != DIV_SLOW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q  <= '0;
      applied_q  <= '0;
      sent_seq_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SESS; s++) begin
        if (admit[s] || sess_end[s]) begin
          waiting_q[s] <= 1'b0;
          applied_q[s] <= 1'b0;
        end else begin
          if (confirm[s]) begin
            waiting_q[s] <= 1'b0;
            applied_q[s] <= 1'b1;
          end
          if (rate_req[s]) begin
            waiting_q[s]  <= 1'b1;
            sent_seq_q[s] <= rate_msg[s].seq;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Strengthening invariants for the induction
  for (genvar s = 0; s < NUM_SESS; s++) begin : g_invariant
    always @(posedge clk) begin
      if (rst_n && !first_q) begin
        i_div: assert (div[s] >= DIV_W'(DIV_MIN) && div[s] <= DIV_SLOW);
        i_unstarted: assert (started[s] || !(outstanding[s] || confirmed[s] || waiting_q[s] ||
                                             applied_q[s]));
        i_target: assert (!live[s] || u_dut.target_q[s] >= DIV_W'(DIV_MIN));
        i_div_slow: assert ((live[s] && started[s] && !paused[s]) || div[s] == DIV_SLOW);
        i_idle: assert (live[s] || !(outstanding[s] || confirmed[s] || started[s] || paused[s]));
        i_outstanding: assert (!outstanding[s] ||
                               (waiting_q[s] && sent_seq_q[s] == u_dut.seq_q[s]));
        i_waiting: assert (!waiting_q[s] || outstanding[s] || paused[s] || !live[s]);
        i_confirmed: assert (!confirmed[s] || applied_q[s]);
      end
    end
  end

  for (genvar s = 0; s < NUM_SESS; s++) begin : g_session
    always @(posedge clk) begin
      if (rst_n) begin
        // All or nothing
        a_idle_nothing: assert (live[s] || held[s] == '0);
        a_paused_nothing: assert (!paused[s] || held[s] == '0);
        a_booked_slow: assert (!live[s] || held[s] == '0 || held[s] >= true_prices[s].slow);
        a_running_now: assert (!live[s] || !started[s] || held[s] == '0 ||
                               held[s] >= true_prices[s].now);

        // Stricter form, without the exception for a session that holds
        // nothing, so a session admitted at a cost of 0 is repriced by a
        // commit like any other
        a_booked_strict: assert (!live[s] || paused[s] || held[s] >= true_prices[s].slow);

        // TOK-22, TOK-23
        a_raise_confirmed: assert (!raise[s] || (!waiting_q[s] && applied_q[s]));

        c_raise: cover (raise[s] && true_prices[s].next > held[s]);
        c_running: cover (live[s] && started[s] && !paused[s] && div[s] != DIV_SLOW &&
                          held[s] == true_prices[s].now);
        c_repriced: cover (commit_q && live[s] && held[s] != '0 && !paused[s]);
      end
    end
  end

endmodule

// =============================================================================
// tb_pwr.sv
// Token manager testbench with engine and power controller models
// =============================================================================

module tb_pwr;
  import lhs_pkg::*;

  // ===========================================================================
  // Clock, reset and scenario
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset is asserted at time zero, ahead of the rising edge that a simulator
  // may give every clock at time zero
  initial rst_n = 1'b0;

  string       scenario;
  bit          verbose;
  int unsigned cycles;
  int unsigned errors;
  int unsigned cycle;

  task automatic fail(string text);
    $error("ERROR: cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                            pwr_req;
  logic [LEVEL_W-1:0]              pwr_level;
  logic                            pwr_ack;
  lhs_cfg_t                        cfg;
  lhs_tables_t                     tables;
  lhs_tables_t                     shadow;
  logic                            commit_pending;
  logic                            commit_apply;
  logic                            offer_valid;
  lhs_cmd_t                        offer_cmd;
  logic [COST_W-1:0]               offer_cost;
  logic                            offer_reserved;
  logic                            offer_take;
  logic                            reserve_valid;
  logic [COST_W-1:0]               reserve_cost;
  logic [TOTAL_W-1:0]              room;
  logic [BUDGET_W-1:0]             budget_in_force;
  logic                            admit;
  logic [PART_W-1:0]               admit_part;
  lhs_cmd_t                        admit_cmd;
  logic [NUM_PART-1:0]             rate_req;
  rate_msg_t [NUM_PART-1:0]        rate_msg;
  logic [NUM_PART-1:0]             rate_ready;
  logic [NUM_PART-1:0]             iso_ready;
  logic [NUM_PART-1:0]             loaded;
  logic [NUM_PART-1:0]             rate_done;
  rate_msg_t [NUM_PART-1:0]        rate_done_msg;
  logic [NUM_PART-1:0]             stall;
  logic [NUM_PART-1:0][SEQ_W-1:0]  stall_epoch;
  logic [NUM_PART-1:0]             sess_end;
  lhs_pwr_status_t                 status;
  logic [NUM_PART-1:0][COST_W-1:0] held;

  lhs_pwr dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .pwr_req_i         (pwr_req),
    .pwr_level_i       (pwr_level),
    .pwr_ack_o         (pwr_ack),
    .cfg_i             (cfg),
    .tables_i          (tables),
    .shadow_i          (shadow),
    .commit_pending_i  (commit_pending),
    .commit_apply_o    (commit_apply),
    .offer_valid_i     (offer_valid),
    .offer_cmd_i       (offer_cmd),
    .offer_cost_i      (offer_cost),
    .offer_reserved_i  (offer_reserved),
    .offer_take_o      (offer_take),
    .reserve_valid_i   (reserve_valid),
    .reserve_cost_i    (reserve_cost),
    .room_o            (room),
    .budget_in_force_o (budget_in_force),
    .admit_o           (admit),
    .admit_part_o      (admit_part),
    .admit_cmd_o       (admit_cmd),
    .rate_req_o        (rate_req),
    .rate_msg_o        (rate_msg),
    .rate_ready_i      (rate_ready),
    .iso_ready_i       (iso_ready),
    .loaded_i          (loaded),
    .rate_done_i       (rate_done),
    .rate_done_msg_i   (rate_done_msg),
    .stall_i           (stall),
    .stall_epoch_i     (stall_epoch),
    .end_i             (sess_end),
    .pwr_status_o      (status),
    .held_tokens_o     (held)
  );

  // ===========================================================================
  // Token model
  // ===========================================================================

  function automatic int price(int b, int f, int d);
    int rate;
    rate = (256 + d - 1) / d;
    return (b * f * rate + 127) / 128;
  endfunction

  // TOK-2: factor(l, m), and before the first load no less than
  // factor(LOC, PLAIN)
  function automatic int factor_eff(lhs_tables_t t, int launch, int mode, bit is_loaded);
    int own;
    int plain;
    own   = int'(t.factor[launch][mode]);
    plain = int'(t.factor[LAUNCH_LOC][TOGGLE_PLAIN]);
    return (is_loaded || own >= plain) ? own : plain;
  endfunction

  // Both launch kinds with one row of factors, as after reset
  function automatic logic [NUM_LAUNCH-1:0][NUM_MODES-1:0][FACTOR_W-1:0] both_rows(
      logic [NUM_MODES-1:0][FACTOR_W-1:0] row);
    return {row, row};
  endfunction

  // A memory session costs ceil(mbase x rate(d) / 16) at divider d (MBS-8)
  function automatic int mem_price(int mbase, int d);
    int rate;
    rate = (256 + d - 1) / d;
    return (mbase * rate + 15) / 16;
  endfunction

  function automatic int budget_of(lhs_tables_t t, int level);
    int entry;
    entry = int'(t.level_budget[level]);
    return (entry < int'(t.cap)) ? entry : int'(t.cap);
  endfunction

  // Per-partition view kept by the testbench
  bit       live      [NUM_PART];
  int       order     [NUM_PART];
  bit       sess_kind [NUM_PART];
  int       mode      [NUM_PART];
  int       sess_launch [NUM_PART];
  int       target    [NUM_PART];
  bit       is_loaded [NUM_PART];
  int       cov_div   [NUM_PART];
  bit       started   [NUM_PART];
  bit       paused    [NUM_PART];
  int       last_seq  [NUM_PART];
  bit       slowing   [NUM_PART];
  int       newest_kind [NUM_PART];
  int       end_at    [NUM_PART];
  int       iso_at    [NUM_PART];
  int       loaded_at [NUM_PART];
  int       idle_until[NUM_PART];
  int       start_at  [NUM_PART];
  bit       cut_throttled[NUM_PART];
  bit       early_paused[NUM_PART];
  int       held_last [NUM_PART];
  int       n_part_throttle[NUM_PART];
  int       n_part_pause[NUM_PART];

  // Engine models
  bit       eng_started [NUM_PART];
  bit       eng_paused  [NUM_PART];
  int       eng_div     [NUM_PART];
  int       eng_epoch   [NUM_PART];
  int       eng_min_div [NUM_PART];
  bit       eng_hold    [NUM_PART];
  bit       eng_refuse  [NUM_PART];
  bit       eng_load    [NUM_PART];
  bit       auto_load;
  int       ack_div     [NUM_PART];
  bit       ack_paused  [NUM_PART];
  rate_msg_t down_msg   [NUM_PART][$];
  int        down_due   [NUM_PART][$];

  localparam int KIND_NONE     = 0;
  localparam int KIND_START    = 1;
  localparam int KIND_RESUME   = 2;
  localparam int KIND_RAISE    = 3;
  localparam int KIND_THROTTLE = 4;
  localparam int KIND_PAUSE    = 5;

  function automatic int table_price(lhs_tables_t t, int p, int d);
    if (sess_kind[p]) begin
      return mem_price(int'(t.mbase[p]), d);
    end
    return price(int'(t.base[p]), factor_eff(t, sess_launch[p], mode[p], is_loaded[p]), d);
  endfunction

  function automatic int sess_price(int p, int d);
    return table_price(tables, p, d);
  endfunction

  // TOK-3 for a logic command, the memory base cost for a memory command
  function automatic int start_cost(lhs_tables_t t, int p, int m, bit k = 1'b0, int l = 0);
    if (k) begin
      return int'(t.mbase[p]);
    end
    return price(int'(t.base[p]), factor_eff(t, l, m, 1'b0), DIV_MAX);
  endfunction

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================

  int unsigned p_offer;
  int unsigned p_memory;
  int unsigned p_ready;
  int unsigned p_stall;
  int unsigned p_abort;
  int unsigned max_engine_delay;
  int unsigned iso_delay_max;
  int unsigned run_min;
  int unsigned run_max;
  bit          random_traffic;
  int          forced_part;
  bit          forced_kind;
  int          forced_mode;
  int          forced_launch;
  int unsigned p_los;
  int          forced_target;

  // ===========================================================================
  // Coverage counters
  // ===========================================================================

  int n_admit;
  int n_start;
  int n_raise;
  int n_throttle;
  int n_pause;
  int n_resume;
  int n_stall;
  int n_commit;
  int n_done_with_send [NUM_PART];
  int n_reset;
  bit quiet;
  bit resets;
  bit in_reset_check;
  int n_cut;
  int n_rise;
  int n_late_cut;
  int n_late_rise;
  int max_cut_latency;
  int max_window_charge;
  int n_memory;
  int mem_raises [DIV_MIN:DIV_MAX];

  // ===========================================================================
  // Power controller model
  // ===========================================================================

  int acked_level;
  int shown_level;
  int req_edges;
  int req_level;
  int req_at;
  int decide_at;
  int fall_at;
  int commit_at;
  bit req_open;
  bit req_decided;
  bit req_commit;
  bit cut_window;
  bit pwr_busy;
  bit commit_busy;

  // Request and acknowledge are checked by the monitor from the pins
  task automatic pwr_request(int level);
    int start;
    pwr_busy = 1'b1;
    wait (pwr_ack == 1'b0);
    tick();
    pwr_level <= LEVEL_W'(level);
    tick();
    pwr_req <= 1'b1;
    start = cycle;
    while (pwr_ack !== 1'b1) begin
      tick();
      if (cycle - start > 20000) begin
        fail($sformatf("no acknowledge for level %0d", level));
        break;
      end
    end
    tick();
    pwr_req <= 1'b0;
    while (pwr_ack !== 1'b0) begin
      tick();
    end
    pwr_busy = 1'b0;
  endtask

  // Handshake of the previous edge
  logic ack_q;
  logic req_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      req_q <= 1'b0;
    end else begin
      ack_q <= pwr_ack;
      req_q <= pwr_req;
    end
  end

  // ===========================================================================
  // Registers model: commit
  // ===========================================================================

  task automatic commit(lhs_tables_t next);
    int start;
    commit_busy = 1'b1;
    wait (commit_pending == 1'b0);
    tick();
    shadow <= next;
    tick();
    commit_pending <= 1'b1;
    start = cycle;
    while (1) begin
      tick();
      if (!commit_pending) begin
        break;
      end
      if (cycle - start > 50000) begin
        fail("commit never applied");
        break;
      end
    end
    commit_busy = 1'b0;
  endtask

  // ===========================================================================
  // Cycle monitor and models
  // ===========================================================================

  bit          expect_held [NUM_PART];
  int          expect_value[NUM_PART];
  bit          expect_raise[NUM_PART];
  int          raise_before[NUM_PART];
  int          ramp_at[$];
  int          ramp_amount[$];
  int          admissions;
  bit          admit_last;
  bit          commit_last;
  lhs_cmd_t    admit_cmd_last;
  int          fit_cycles;
  int          hold_sum;
  lhs_tables_t shadow_seen;
  int          shadow_at;

  // TOK-20: a grant at cycle c, with every ramp amount granted in cycles
  // c - 271 to c, stays within RAMP_STEP in force at c
  localparam int RAMP_HOLD = RAMP_WINDOW + 16;

  task automatic charge(int amount, int at);
    int sum;
    while (ramp_at.size() != 0 && ramp_at[0] <= at - RAMP_HOLD) begin
      void'(ramp_at.pop_front());
      void'(ramp_amount.pop_front());
    end
    sum = amount;
    foreach (ramp_amount[i]) begin
      sum += ramp_amount[i];
    end
    if (amount != 0) begin
      ramp_at.push_back(at);
      ramp_amount.push_back(amount);
    end
    if (verbose) begin
      $display("cycle %0d charge %0d rolling window %0d", at, amount, sum);
    end
    if (sum > max_window_charge) begin
      max_window_charge = sum;
    end
    if (sum > int'(tables.ramp_step)) begin
      fail($sformatf("ramp: %0d tokens granted in %0d cycles up to cycle %0d, step %0d",
                     sum, RAMP_HOLD, at, tables.ramp_step));
    end
  endtask

  function automatic bit newer(int a, int b);
    return order[a] > order[b];
  endfunction

  task automatic monitor_step();
    if (!rst_n) begin
      cycle         <= 0;
      ramp_at.delete();
      ramp_amount.delete();
      acked_level    = 0;
      shown_level    = 0;
      req_edges      = 0;
      req_open       = 1'b0;
      req_decided    = 1'b0;
      commit_at      = -100;
      cut_window     = 1'b0;
      admit_last     = 1'b0;
      commit_last    = 1'b0;
      fit_cycles     = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        live[p]         = 1'b0;
        early_paused[p] = 1'b0;
        held_last[p]    = 0;
        expect_held[p]  = 1'b0;
        expect_raise[p] = 1'b0;
        eng_started[p]  = 1'b0;
        eng_paused[p]   = 1'b0;
        down_msg[p].delete();
        down_due[p].delete();
      end
      // Nothing is acknowledged or held while the reset is asserted
      if (in_reset_check && (pwr_ack !== 1'b0 || held !== '0 || rate_req !== '0 || offer_take !== 1'b0)) begin
        fail("outputs not at their reset values during reset");
      end
    end else begin
      automatic int          sum_held;
      automatic int          acked_budget;
      automatic bit          commit_now;
      automatic bit          other_event [NUM_PART];
      automatic int          done_seq    [NUM_PART];
      automatic int          done_kind   [NUM_PART];

      cycle <= cycle + 1;

      // Expectations from the previous cycle
      for (int p = 0; p < NUM_PART; p++) begin
        if (expect_held[p] && int'(held[p]) != expect_value[p]) begin
          fail($sformatf("partition %0d holds %0d, model %0d", p, held[p], expect_value[p]));
        end
        if (expect_raise[p]) begin
          charge(int'(held[p]) - raise_before[p], cycle - 1);
        end
        expect_held[p]  = 1'b0;
        expect_raise[p] = 1'b0;
      end

      // A session paused before its start grant gets no message (TOK-26). It
      // shows as a booking that falls to 0 outside a commit, and it is
      // re-booked when its holding returns. A booking of 0 shows neither.
      for (int p = 0; p < NUM_PART; p++) begin
        if (live[p] && !started[p]) begin
          if (held[p] != 0) begin
            early_paused[p] = 1'b0;
          end else if (held_last[p] != 0 && !commit_last) begin
            early_paused[p] = 1'b1;
          end
        end
        held_last[p] = int'(held[p]);
      end
      commit_last = commit_apply;

      // Budget request, with edge 0 the first edge that samples it high
      if (pwr_req && !req_q) begin
        req_open    = 1'b1;
        req_decided = 1'b0;
        req_commit  = 1'b0;
        req_at      = cycle;
        req_level   = int'(pwr_level);
        for (int p = 0; p < NUM_PART; p++) begin
          cut_throttled[p] = 1'b0;
        end
      end
      if (req_open && commit_apply) begin
        req_commit = 1'b1;
      end

      // A request is decided at edge 3 (TOK-6, TOK-7), but not in the cycle a
      // commit is applied or the 5 cycles after it (TOK-8)
      if (req_open && !req_decided && cycle >= req_at + 3 && int'(cycle) >= commit_at + 6 &&
          !commit_apply) begin
        req_decided = 1'b1;
        decide_at   = cycle;
        cut_window  = budget_of(tables, req_level) < budget_of(tables, acked_level);
        if (cut_window) begin
          n_cut++;
          n_late_cut += (decide_at > req_at + 3);
        end else begin
          n_rise++;
          n_late_rise += (decide_at > req_at + 3);
        end
        if (verbose) begin
          $display("cycle %0d request level %0d from cycle %0d decided, cut %0d", cycle,
                   req_level, req_at, cut_window);
        end
      end

      // Acknowledge rise. A rise is acknowledged at edge 3, so the monitor
      // first sees it at edge 4 (TOK-6).
      if (pwr_ack && !ack_q) begin
        if (!req_open || !req_decided) begin
          fail("acknowledge before the request was decided");
        end
        if (!cut_window && !req_commit && !commit_pending && decide_at == req_at + 3 &&
            cycle != req_at + 4) begin
          fail($sformatf("rise acknowledged at edge %0d", cycle - req_at - 1));
        end
        if (cut_window && cycle - req_at > max_cut_latency) begin
          max_cut_latency = cycle - req_at;
        end
        acked_level = req_level;
        req_open    = 1'b0;
        cut_window  = 1'b0;
        for (int p = 0; p < NUM_PART; p++) begin
          ack_div[p]    = eng_div[p];
          ack_paused[p] = eng_paused[p];
        end
      end

      // Acknowledge fall at edge 2 of the dropped request, first seen at edge 3 (TOK-8)
      if (!pwr_req && req_q) begin
        fall_at = cycle;
      end
      if (!pwr_ack && ack_q && cycle != fall_at + 3) begin
        fail($sformatf("acknowledge fell at edge %0d", cycle - fall_at - 1));
      end

      // Status and headroom agree with the model. The requested level shows
      // from edge 3 of the request, counting the first edge that samples it
      // high as edge 0, and the acknowledged budget from the acknowledge.
      if (status.level != LEVEL_W'(shown_level) ||
          int'(status.budget_acked) != budget_of(tables, acked_level)) begin
        fail($sformatf("status shows level %0d budget %0d, model level %0d budget %0d",
                       status.level, status.budget_acked, shown_level,
                       budget_of(tables, acked_level)));
      end
      if (pwr_req) begin
        req_edges++;
        if (req_edges == 4) begin
          shown_level = req_level;
        end
      end else begin
        req_edges = 0;
      end
      if (budget_in_force > status.budget_acked || status.budget_in_force != budget_in_force) begin
        fail($sformatf("budget in force %0d above the acknowledged budget", budget_in_force));
      end

      // Admission reaches the session table in the next cycle
      if (admit != admit_last || (admit && (admit_part != admit_cmd_last.part ||
                                            admit_cmd != admit_cmd_last))) begin
        fail("admission not passed to the session table");
      end
      admit_last     = offer_take;
      admit_cmd_last = offer_cmd;

      // Token invariant and engine coverage
      sum_held     = 0;
      acked_budget = budget_of(tables, acked_level);
      for (int p = 0; p < NUM_PART; p++) begin
        sum_held += int'(held[p]);
        if (live[p] && eng_started[p] && !eng_paused[p]) begin
          if (sess_price(p, eng_div[p]) > int'(held[p])) begin
            fail($sformatf("partition %0d runs at divider %0d (%0d tokens) holding %0d",
                           p, eng_div[p], sess_price(p, eng_div[p]), held[p]));
          end
        end
      end
      hold_sum = sum_held;

      // The headroom offered to the scheduler never exceeds the real one while
      // grants run
      if (!status.grants_stopped && int'(room) > 0 && int'(room) > int'(budget_in_force) - sum_held) begin
        fail($sformatf("headroom %0d above budget in force %0d less held total %0d", room,
                       budget_in_force, sum_held));
      end

      // A cut is acknowledged within 3 cycles of the held total fitting,
      // counted from 3 cycles after its decision
      if (cut_window && cycle >= decide_at + 3 && !pwr_ack &&
          sum_held <= budget_of(tables, req_level)) begin
        fit_cycles++;
        if (fit_cycles > 3) begin
          fail($sformatf("cut to %0d not acknowledged %0d cycles after the held total fit",
                         budget_of(tables, req_level), fit_cycles));
        end
      end else begin
        fit_cycles = 0;
      end
      if (sum_held > acked_budget) begin
        fail($sformatf("held total %0d above acknowledged budget %0d", sum_held, acked_budget));
      end

      // Grants stop during a cut, once the request has crossed
      if (cut_window && cycle >= req_at + 6) begin
        if (offer_take) begin
          fail("admission during a cut");
        end
        for (int p = 0; p < NUM_PART; p++) begin
          if (rate_req[p] && !rate_msg[p].rate.pause && rate_msg[p].rate.div != DIV_W'(DIV_MAX)) begin
            fail($sformatf("raise for partition %0d during a cut", p));
          end
        end
        if (commit_apply) begin
          fail("commit applied during a cut");
        end
      end

      // A confirmation taken in the cycle that a newer SET_RATE is issued was
      // sent ahead of it, so it is matched against the messages of earlier cycles
      for (int p = 0; p < NUM_PART; p++) begin
        other_event[p] = rate_done[p] || stall[p] || sess_end[p] || loaded[p];
        done_seq[p]    = last_seq[p];
        done_kind[p]   = newest_kind[p];
      end

      // Admission
      if (offer_take) begin
        automatic int p = int'(offer_cmd.part);
        if (!offer_valid) begin
          fail("offer taken without an offer");
        end
        if (live[p]) begin
          fail($sformatf("partition %0d admitted twice", p));
        end
        if (sum_held + int'(offer_cost) > int'(budget_in_force_model())) begin
          fail($sformatf("admission of %0d tokens over budget in force", offer_cost));
        end
        live[p]         = 1'b1;
        order[p]        = admissions;
        admissions++;
        sess_kind[p]    = offer_cmd.kind == KIND_MEMORY;
        mode[p]         = int'(offer_cmd.mode);
        sess_launch[p]  = int'(offer_cmd.launch);
        target[p]       = (offer_cmd.target_div < DIV_MIN) ? DIV_MIN :
                          (offer_cmd.target_div > DIV_MAX) ? DIV_MAX : int'(offer_cmd.target_div);
        is_loaded[p]    = 1'b0;
        cov_div[p]      = DIV_MAX;
        started[p]      = 1'b0;
        paused[p]       = 1'b0;
        early_paused[p] = 1'b0;
        slowing[p]      = 1'b0;
        newest_kind[p]  = KIND_NONE;
        last_seq[p]     = -1;
        iso_at[p]       = cycle + 4 + $urandom_range(0, iso_delay_max);
        loaded_at[p]    = -1;
        end_at[p]       = cycle + $urandom_range(run_min, run_max);
        eng_started[p]  = 1'b0;
        eng_paused[p]   = 1'b0;
        eng_div[p]      = DIV_MAX;
        eng_epoch[p]    = 0;
        eng_min_div[p]  = DIV_MAX;
        down_msg[p].delete();
        down_due[p].delete();
        expect_held[p]  = 1'b1;
        expect_value[p] = int'(offer_cost);
        n_admit++;
        n_memory += int'(sess_kind[p]);
      end

      // Rate messages from the DUT
      for (int p = 0; p < NUM_PART; p++) begin
        if (verbose && (rate_req[p] || rate_done[p] || stall[p] || sess_end[p] || loaded[p])) begin
          $display("cycle %0d p%0d req %0d msg %p done %0d %p stall %0d end %0d loaded %0d held %0d",
                   cycle, p, rate_req[p], rate_msg[p], rate_done[p], rate_done_msg[p], stall[p],
                   sess_end[p], loaded[p], held[p]);
        end
        if (rate_req[p]) begin
          automatic rate_msg_t m = rate_msg[p];
          if (!rate_ready[p]) begin
            fail($sformatf("rate message to partition %0d without ready", p));
          end
          if (!live[p]) begin
            fail($sformatf("rate message to idle partition %0d", p));
          end
          if (int'(m.seq) != ((last_seq[p] + 1) & 8'hff)) begin
            fail($sformatf("partition %0d seq %0d after %0d", p, m.seq, last_seq[p]));
          end
          last_seq[p] = int'(m.seq);
          if (m.start) begin
            if (started[p]) begin
              fail($sformatf("second start grant for partition %0d", p));
            end
            started[p]     = 1'b1;
            newest_kind[p] = KIND_START;
            charge(int'(held[p]), cycle);
            start_at[p] = cycle;
            n_start++;
          end else if (m.rate.pause) begin
            newest_kind[p] = KIND_PAUSE;
            slowing[p]     = 1'b1;
            n_pause++;
            n_part_pause[p]++;
            check_newest_first(p, 1'b1);
          end else if (paused[p]) begin
            newest_kind[p]  = KIND_RESUME;
            paused[p]       = 1'b0;
            cov_div[p]      = DIV_MAX;
            expect_held[p]  = !other_event[p];
            expect_value[p] = sess_price(p, DIV_MAX);
            charge(sess_price(p, DIV_MAX), cycle);
            n_resume++;
          end else if (int'(m.rate.div) < cov_div[p]) begin
            if (int'(m.rate.div) != cov_div[p] - 1) begin
              fail($sformatf("partition %0d raised by more than one step", p));
            end
            if (int'(m.rate.div) < target[p]) begin
              fail($sformatf("partition %0d raised past its target", p));
            end
            newest_kind[p]  = KIND_RAISE;
            cov_div[p]      = int'(m.rate.div);
            if (sess_kind[p]) begin
              mem_raises[cov_div[p]]++;
            end
            expect_held[p]  = !other_event[p];
            expect_value[p] = (sess_price(p, cov_div[p]) > int'(held[p])) ? sess_price(p, cov_div[p]) :
                              int'(held[p]);
            expect_raise[p] = 1'b1;
            raise_before[p] = int'(held[p]);
            n_raise++;
          end else if (int'(m.rate.div) == DIV_MAX) begin
            newest_kind[p] = KIND_THROTTLE;
            slowing[p]     = 1'b1;
            cut_throttled[p] = cut_throttled[p] || cut_window;
            n_throttle++;
            n_part_throttle[p]++;
            check_newest_first(p, 1'b0);
          end else begin
            fail($sformatf("partition %0d: rate message %0d not understood", p, m.rate.div));
          end
          down_msg[p].push_back(m);
          down_due[p].push_back(cycle + 2 + $urandom_range(0, max_engine_delay));
        end
      end

      // Commit, at least 7 cycles after the shadow tables last changed
      if (shadow !== shadow_seen) begin
        shadow_seen = shadow;
        shadow_at   = cycle;
      end
      if (commit_apply && cycle - shadow_at < 7) begin
        fail($sformatf("commit applied %0d cycles after the shadow tables changed",
                       cycle - shadow_at));
      end
      commit_now = commit_apply;
      if (commit_apply) begin
        automatic int repriced = 0;
        for (int p = 0; p < NUM_PART; p++) begin
          automatic int value = 0;
          if (commit_repriced(p)) begin
            value = table_price(shadow, p, cov_div[p]);
          end
          repriced += value;
          if (live[p] && !other_event[p] && !rate_req[p]) begin
            expect_held[p]  = 1'b1;
            expect_value[p] = value;
          end
        end
        if (repriced > budget_of(shadow, acked_level)) begin
          fail($sformatf("commit applied with repriced total %0d over %0d", repriced,
                         budget_of(shadow, acked_level)));
        end
        n_commit++;
        commit_at = cycle;
      end

      // Session-table inputs of the previous cycle took effect in the DUT
      for (int p = 0; p < NUM_PART; p++) begin
        if (loaded[p]) begin
          is_loaded[p] = 1'b1;
        end
        if (stall[p]) begin
          paused[p]       = 1'b1;
          slowing[p]      = 1'b0;
          cov_div[p]      = DIV_MAX;
          newest_kind[p]  = KIND_NONE;
          expect_held[p]  = 1'b1;
          expect_value[p] = 0;
        end
        if (rate_done[p] && int'(rate_done_msg[p].seq) == done_seq[p] && done_kind[p] != KIND_NONE) begin
          if (rate_req[p]) begin
            n_done_with_send[p]++;
          end
          if (!rate_done_msg[p].no_effect) begin
            if (done_kind[p] == KIND_THROTTLE) begin
              cov_div[p] = DIV_MAX;
            end
            if (done_kind[p] == KIND_PAUSE) begin
              cov_div[p]      = DIV_MAX;
              paused[p]       = 1'b1;
              expect_held[p]  = !stall[p];
              expect_value[p] = 0;
            end
          end
          if (!rate_req[p]) begin
            slowing[p]     = 1'b0;
            newest_kind[p] = KIND_NONE;
          end
        end
        if (sess_end[p]) begin
          live[p]         = 1'b0;
          expect_held[p]  = 1'b1;
          expect_value[p] = 0;
          idle_until[p]   = cycle + $urandom_range(2, 40);
        end
      end
      if (commit_now) begin
        tables         <= shadow;
        commit_pending <= 1'b0;
      end
    end
  endtask

  // TOK-28: every session that is neither idle nor paused, whatever it holds
  function automatic bit commit_repriced(int p);
    return live[p] && !paused[p] && !early_paused[p];
  endfunction

  function automatic int budget_in_force_model();
    int acked_budget;
    int cut_budget;
    acked_budget = budget_of(tables, acked_level);
    if (!req_open || !req_decided) begin
      return acked_budget;
    end
    cut_budget = budget_of(tables, req_level);
    return (cut_budget < acked_budget) && (cycle >= req_at + 6) ? cut_budget : acked_budget;
  endfunction

  // Throttles and pauses go to the newest sessions first
  task automatic check_newest_first(int s, bit is_pause);
    if (!cut_window || commit_pending) begin
      if (is_pause && !commit_pending) begin
        fail($sformatf("pause for partition %0d outside a cut or commit", s));
      end
      return;
    end
    for (int n = 0; n < NUM_PART; n++) begin
      if (n != s && live[n] && newer(n, s) && rate_ready[n] && !sess_end[n]) begin
        if (is_pause && !started[n]) begin
          // Released in the same cycle without a message
          expect_held[n]  = 1'b1;
          expect_value[n] = 0;
        end else if (is_pause) begin
          if (!paused[n] && !(slowing[n] && newest_kind[n] == KIND_PAUSE) && held[n] != 0 &&
              !(rate_req[n] && rate_msg[n].rate.pause)) begin
            fail($sformatf("partition %0d paused before newer partition %0d", s, n));
          end
        end else begin
          if (started[n] && !paused[n] && cov_div[n] < DIV_MAX && !slowing[n] && !rate_req[n]) begin
            fail($sformatf("partition %0d throttled before newer partition %0d", s, n));
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Session table and engine drivers
  // ===========================================================================

  task automatic engine_step();
    if (!rst_n) begin
      rate_ready    <= '0;
      iso_ready     <= '0;
      loaded        <= '0;
      rate_done     <= '0;
      rate_done_msg <= '0;
      stall         <= '0;
      stall_epoch   <= '0;
      sess_end      <= '0;
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        automatic bit up_used = 1'b0;
        rate_ready[p] <= ($urandom_range(0, 99) < p_ready);
        iso_ready[p]  <= 1'b0;
        loaded[p]     <= 1'b0;
        rate_done[p]  <= 1'b0;
        stall[p]      <= 1'b0;
        sess_end[p]   <= 1'b0;

        if (live[p] && !offer_take_for(p)) begin
          // Engine reports its partition ready for the start grant
          if (cycle == iso_at[p]) begin
            iso_ready[p] <= 1'b1;
          end

          // Apply the oldest rate message when it is due
          if (down_msg[p].size() != 0 && cycle >= down_due[p][0] && !eng_hold[p]) begin
            automatic rate_msg_t m = down_msg[p].pop_front();
            automatic rate_msg_t echo = m;
            void'(down_due[p].pop_front());
            if (int'(m.epoch) != eng_epoch[p] || (eng_refuse[p] && !m.start)) begin
              echo.no_effect = 1'b1;
              eng_refuse[p]  = 1'b0;
            end else if (m.start) begin
              eng_started[p] = 1'b1;
              eng_div[p]     = DIV_MAX;
              loaded_at[p]   = (auto_load && !sess_kind[p]) ? cycle + 10 + $urandom_range(0, 200) : -1;
            end else if (m.rate.pause) begin
              eng_paused[p] = 1'b1;
            end else begin
              eng_paused[p] = 1'b0;
              eng_div[p]    = int'(m.rate.div);
              if (eng_div[p] < eng_min_div[p]) begin
                eng_min_div[p] = eng_div[p];
              end
            end
            rate_done[p]     <= 1'b1;
            rate_done_msg[p] <= echo;
            up_used = 1'b1;
          end

          // First load complete
          if (!up_used && eng_load[p]) begin
            loaded[p]   <= 1'b1;
            eng_load[p]  = 1'b0;
            up_used = 1'b1;
          end
          if (!up_used && cycle == loaded_at[p]) begin
            loaded[p] <= 1'b1;
            up_used = 1'b1;
          end
          if (!up_used && loaded_at[p] >= 0 && cycle > loaded_at[p] && !is_loaded[p]) begin
            loaded[p] <= 1'b1;
            loaded_at[p] = cycle;
            up_used = 1'b1;
          end

          // Engine pauses itself after a long stall
          if (!up_used && eng_started[p] && !eng_paused[p] && ($urandom_range(0, 99999) < p_stall)) begin
            eng_epoch[p]   = (eng_epoch[p] + 1) & 8'hff;
            eng_paused[p]  = 1'b1;
            eng_div[p]     = DIV_MAX;
            stall[p]       <= 1'b1;
            stall_epoch[p] <= SEQ_W'(eng_epoch[p]);
            n_stall++;
            up_used = 1'b1;
          end

          // Session end, or an abort at any time
          if (!up_used && (cycle >= end_at[p] || ($urandom_range(0, 99999) < p_abort))) begin
            sess_end[p] <= 1'b1;
            down_msg[p].delete();
            down_due[p].delete();
            eng_started[p] = 1'b0;
            eng_paused[p]  = 1'b0;
          end
        end
      end
    end
  endtask

  function automatic bit offer_take_for(int p);
    return offer_take && int'(offer_cmd.part) == p;
  endfunction

  // ===========================================================================
  // Offers
  // ===========================================================================

  task automatic offer_step();
    if (!rst_n) begin
      offer_valid    <= 1'b0;
      offer_cmd      <= '0;
      offer_cost     <= '0;
      offer_reserved <= 1'b0;
    end else begin
      offer_valid    <= 1'b0;
      offer_reserved <= 1'b0;
      if (forced_part >= 0) begin
        if (!live[forced_part] && !offer_take) begin
          automatic lhs_cmd_t c = '0;
          c.part       = PART_W'(forced_part);
          c.kind       = sess_kind_e'(forced_kind);
          c.mode       = toggle_mode_e'(forced_mode);
          c.launch     = launch_e'(forced_launch);
          c.target_div = DIV_W'(forced_target);
          offer_valid <= 1'b1;
          offer_cmd   <= c;
          offer_cost  <= COST_W'(start_cost(tables, forced_part, forced_mode, forced_kind,
                                            forced_launch));
          offer_reserved <= reserve_valid;
        end
      end else if (random_traffic && !offer_valid && !commit_apply &&
                   $urandom_range(0, 99) < p_offer) begin
        automatic int p = $urandom_range(0, NUM_PART - 1);
        if (!live[p] && cycle > idle_until[p]) begin
          automatic lhs_cmd_t c = '0;
          c.part       = PART_W'(p);
          c.kind       = sess_kind_e'($urandom_range(0, 99) < p_memory);
          c.mode       = toggle_mode_e'($urandom_range(0, 3));
          c.launch     = launch_e'($urandom_range(0, 99) < p_los);
          c.target_div = DIV_W'($urandom_range(DIV_MIN, DIV_MAX));
          offer_valid <= 1'b1;
          offer_cmd   <= c;
          offer_cost  <= COST_W'(start_cost(tables, p, int'(c.mode), c.kind, int'(c.launch)));
        end
      end
    end
  endtask

  // ===========================================================================
  // Testbench process
  // ===========================================================================

  // The monitor, the engine models and the offers share their state, so they
  // run in one process and in this order. The engines and the offers then act
  // on the monitor's view of the same edge (a session that has just ended
  // stays ended), and the monitor checks the engines as they were before it.
  always @(posedge clk) begin
    monitor_step();
    engine_step();
    offer_step();
  end

  // Scenario code wakes here, after every process of the edge has run, so
  // that what it reads and writes never depends on process order
  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // Table helpers
  // ===========================================================================

  function automatic lhs_tables_t random_tables(int base_max, int step_min);
    lhs_tables_t t;
    t = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      t.base[p]  = BASE_W'($urandom_range(8, base_max));
      t.mbase[p] = BASE_W'($urandom_range(8, base_max));
    end
    t.factor[LAUNCH_LOC][TOGGLE_PLAIN] = 4'd8;
    t.factor[LAUNCH_LOC][TOGGLE_HALF]  = FACTOR_W'($urandom_range(3, 10));
    t.factor[LAUNCH_LOC][TOGGLE_QUART] = FACTOR_W'($urandom_range(2, 8));
    t.factor[LAUNCH_LOC][TOGGLE_EIGHT] = FACTOR_W'($urandom_range(1, 6));

    // LOS factors above and below their LOC entries and the flush floor
    for (int m = 0; m < NUM_MODES; m++) begin
      t.factor[LAUNCH_LOS][m] = FACTOR_W'($urandom_range(1, 12));
    end
    t.level_budget[0] = 10'd1023;
    for (int l = 1; l < NUM_LEVELS; l++) begin
      t.level_budget[l] = BUDGET_W'($urandom_range(0, 1023));
    end
    t.cap       = BUDGET_W'($urandom_range(700, 1023));
    t.ramp_step = BUDGET_W'($urandom_range(step_min, 1023));
    return t;
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic wait_live(int p);
    int start;
    start = cycle;
    while (!live[p]) begin
      tick();
      if (cycle - start > 5000) begin
        fail($sformatf("partition %0d never admitted", p));
        break;
      end
    end
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    tick(4);
    rst_n <= 1'b1;
    tick();
  endtask

  // Central reset in mid-traffic, with the power controller and commits
  // idle. This thread acts 1 ns after the request and commit threads of the
  // same edge, so a request or commit that starts at that edge is always
  // waited for and one that would start is always held back.
  task automatic reset_in_traffic();
    forever begin
      tick($urandom_range(4000, 12000));
      #1;
      quiet = 1'b1;
      while (pwr_busy || commit_busy || commit_pending) begin
        tick();
        #1;
      end
      rst_n <= 1'b0;
      tick(2);
      #1;
      in_reset_check = 1'b1;
      tick($urandom_range(1, 4));
      #1;
      in_reset_check = 1'b0;
      rst_n <= 1'b1;
      n_reset++;
      quiet = 1'b0;
    end
  endtask

  task automatic run_random();
    int step_min;
    if (!$value$plusargs("step_min=%d", step_min)) begin
      step_min = 40;
    end
    tables         = random_tables(300, step_min);
    shadow         = tables;
    random_traffic = 1'b1;
    reset_dut();
    fork
      begin
        tick(cycles);
      end
      begin
        forever begin
          tick($urandom_range(300, 2500));
          if (!quiet) begin
            pwr_request($urandom_range(0, NUM_LEVELS - 1));
          end
        end
      end
      begin
        wait (resets);
        reset_in_traffic();
      end
      begin
        forever begin
          automatic lhs_tables_t next;
          tick($urandom_range(1000, 5000));
          next = tables;
          // Lower budgets and raise base costs as often as the reverse
          for (int p = 0; p < NUM_PART; p++) begin
            if ($urandom_range(0, 2) == 0) begin
              next.base[p] = BASE_W'($urandom_range(8, 400));
            end
            if ($urandom_range(0, 2) == 0) begin
              next.mbase[p] = BASE_W'($urandom_range(8, 400));
            end
          end
          for (int l = 0; l < NUM_LEVELS; l++) begin
            if ($urandom_range(0, 2) == 0) begin
              next.level_budget[l] = BUDGET_W'($urandom_range(100, 1023));
            end
          end
          if ($urandom_range(0, 3) == 0) begin
            next.cap = BUDGET_W'($urandom_range(300, 1023));
          end
          if ($urandom_range(0, 3) == 0) begin
            next.ramp_step = BUDGET_W'($urandom_range(step_min, 1023));
          end
          if ($urandom_range(0, 3) == 0) begin
            next.factor[LAUNCH_LOC][TOGGLE_HALF] = FACTOR_W'($urandom_range(3, 12));
          end
          if ($urandom_range(0, 2) == 0) begin
            next.factor[LAUNCH_LOS][$urandom_range(0, NUM_MODES - 1)] =
                FACTOR_W'($urandom_range(1, 12));
          end
          if (!quiet) begin
            commit(next);
          end
        end
      end
    join_any
    disable fork;
  endtask

  // One session with a large base raises only as far as the budget allows
  task automatic run_dr7();
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd400;
    end
    tables.base[1]         = 10'd1023;
    tables.factor          = both_rows('{4'd15, 4'd15, 4'd15, 4'd8});
    tables.level_budget    = '{default: 10'd1023};
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 200000;
    run_max                = 200000;
    reset_dut();

    // Start cost ceil(1023 x 15 / 8) = 1919 never fits a budget of 1023
    forced_part   = 1;
    forced_mode   = TOGGLE_EIGHT;
    forced_target = 4;
    tick(200);
    if (live[1]) begin
      fail("a command priced above the budget was admitted");
    end

    // Base 400 plain: divider 7 costs 925 tokens, divider 6 costs 1075
    forced_part   = 0;
    forced_mode   = TOGGLE_PLAIN;
    forced_target = 4;
    tick(3000);
    forced_part = -1;
    if (eng_div[0] != 7 || int'(held[0]) != price(400, 8, 7) || eng_min_div[0] != 7) begin
      fail($sformatf("divider %0d (fastest %0d) holding %0d, model divider 7 holding %0d",
                     eng_div[0], eng_min_div[0], held[0], price(400, 8, 7)));
    end
  endtask

  // Cuts below the slowest cost of the newest sessions
  task automatic run_cut();
    int bases[4];
    int parts[4];
    int target_budget;
    int lows[4];
    int keep;
    int sum;
    tables = '0;
    bases  = '{60, 100, 80, 45};
    parts  = '{5, 2, 17, 9};
    for (int i = 0; i < 4; i++) begin
      tables.base[parts[i]] = BASE_W'(bases[i]);
    end
    tables.factor       = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget[0] = 10'd1023;
    tables.level_budget[1] = 10'd200;
    tables.level_budget[2] = 10'd40;
    tables.level_budget[3] = 10'd200;
    tables.level_budget[4] = 10'd500;
    tables.level_budget[5] = 10'd700;
    tables.level_budget[6] = 10'd900;
    tables.level_budget[7] = 10'd1023;
    tables.cap          = 10'd1023;
    tables.ramp_step    = 10'd1023;
    shadow              = tables;
    run_min             = 200000;
    run_max             = 200000;
    reset_dut();

    // Admit the four sessions in order, each to divider 8 (570 tokens in all)
    for (int i = 0; i < 4; i++) begin
      forced_part   = parts[i];
      forced_mode   = TOGGLE_PLAIN;
      forced_target = 8;
      wait_live(parts[i]);
      forced_part = -1;
      tick(100);
    end
    tick(2000);

    // Level 1: 200 tokens fit only the two oldest sessions at divider 16
    pwr_request(1);
    target_budget = 200;
    keep = 0;
    sum  = 0;
    for (int i = 0; i < 4; i++) begin
      lows[i] = price(bases[i], 8, DIV_MAX);
      if (sum + lows[i] <= target_budget && keep == i) begin
        sum += lows[i];
        keep++;
      end
    end
    for (int i = 0; i < 4; i++) begin
      automatic int p = parts[i];
      if (i < keep && (ack_paused[p] || ack_div[p] != DIV_MAX)) begin
        fail($sformatf("partition %0d: paused %0d divider %0d, model divider 16", p, ack_paused[p], ack_div[p]));
      end
      if (i >= keep && !ack_paused[p]) begin
        fail($sformatf("partition %0d runs, model paused", p));
      end
    end
    if (keep != 2) begin
      fail($sformatf("cut scenario set up wrongly, %0d kept", keep));
    end

    // Back to full budget: paused sessions resume and raise again
    pwr_request(7);
    tick(3000);
    for (int i = 0; i < 4; i++) begin
      if (eng_paused[parts[i]]) begin
        fail($sformatf("partition %0d never resumed", parts[i]));
      end
    end

    // Level 4 (500): the two newest sessions are throttled and nothing pauses.
    // The cut can be acknowledged once the first throttle is confirmed, so the
    // second is checked as sent rather than applied.
    pwr_request(4);
    for (int i = 0; i < 4; i++) begin
      automatic int p = parts[i];
      if (ack_paused[p]) begin
        fail($sformatf("partition %0d paused where throttling was enough", p));
      end
      if (i < 2 && (ack_div[p] != 8 || cut_throttled[p])) begin
        fail($sformatf("partition %0d at divider %0d after the cut to 500", p, ack_div[p]));
      end
      if (i >= 2 && !cut_throttled[p]) begin
        fail($sformatf("partition %0d not throttled by the cut to 500", p));
      end
    end
    tick(500);
  endtask

  // Start grants against the rolling ramp window. Six sessions wait together
  // with start costs of 60, 40, 60, 60, 60 and 60 under a step of 100. The
  // second fits beside the first at once. Every later one must wait until
  // the 60 granted two starts before it has left the window, which TOK-20
  // allows from 272 cycles after that grant and requires within 281.
  task automatic run_ramp();
    int costs[6];
    int starts[6];
    costs = '{60, 40, 60, 60, 60, 60};
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd60;
    end
    for (int i = 0; i < 6; i++) begin
      tables.base[i] = BASE_W'(costs[i]);
    end
    tables.factor       = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget = '{default: 10'd1023};
    tables.cap          = 10'd1023;
    tables.ramp_step    = 10'd100;
    shadow              = tables;
    run_min             = 200000;
    run_max             = 200000;
    reset_dut();
    for (int i = 0; i < 6; i++) begin
      forced_part   = i;
      forced_mode   = TOGGLE_PLAIN;
      forced_target = 16;
      wait_live(i);
    end
    forced_part = -1;
    begin
      automatic int start = cycle;
      while (!eng_started[5] && cycle - start < 3000) begin
        tick();
      end
    end
    for (int i = 0; i < 6; i++) begin
      starts[i] = started[i] ? start_at[i] : -1;
    end
    $display("start grants at cycles %0d %0d %0d %0d %0d %0d",
             starts[0], starts[1], starts[2], starts[3], starts[4], starts[5]);
    for (int i = 0; i < 6; i++) begin
      if (starts[i] < 0) begin
        fail($sformatf("partition %0d got no start grant", i));
        return;
      end
    end
    if (starts[1] - starts[0] > 4) begin
      fail($sformatf("start of 40 waited %0d cycles beside one of 60", starts[1] - starts[0]));
    end
    for (int i = 2; i < 6; i++) begin
      automatic int gap = starts[i] - starts[(i == 2) ? 0 : i - 1];
      if (gap < RAMP_HOLD || gap > RAMP_HOLD + 9) begin
        fail($sformatf("partition %0d started %0d cycles after the grant it waited for", i, gap));
      end
    end
    tick(200);
  endtask

  // A reservation throttles newest first and never pauses
  task automatic run_reserve();
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd60;
    end
    tables.factor       = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget = '{default: 10'd700};
    tables.cap          = 10'd1023;
    tables.ramp_step    = 10'd1023;
    shadow              = tables;
    run_min             = 200000;
    run_max             = 200000;
    reset_dut();
    for (int i = 0; i < 4; i++) begin
      forced_part   = i;
      forced_mode   = TOGGLE_PLAIN;
      forced_target = 4;
      wait_live(i);
      forced_part = -1;
      tick(50);
    end
    tick(3000);

    // 4 sessions at divider 4 hold 4 x 240 = 960 > 700, so they stop short
    reserve_valid <= 1'b1;
    reserve_cost  <= COST_W'(start_cost(tables, 10, TOGGLE_PLAIN) + 200);
    tick(10);
    begin
      automatic int start = cycle;
      while (hold_sum + int'(reserve_cost) > budget_of(tables, acked_level)) begin
        tick();
        if (cycle - start > 5000) begin
          fail("reservation never fits");
          break;
        end
      end
    end
    if (n_pause != 0) begin
      fail("a reservation paused a session");
    end
    if (!eng_paused[0] && eng_div[0] == DIV_MAX && eng_div[3] != DIV_MAX) begin
      fail("reservation throttled the oldest session before the newest");
    end
    // No raise is granted while the reservation stands
    begin
      automatic int raises = n_raise;
      tick(500);
      if (n_raise != raises) begin
        fail("raise granted during a reservation");
      end
    end
    forced_part    = 10;
    forced_mode    = TOGGLE_PLAIN;
    forced_target  = 16;
    tick(20);
    if (!live[10]) begin
      fail("reserved command not admitted once it fit");
    end
    forced_part   = -1;
    reserve_valid <= 1'b0;
    tick(200);
  endtask

  // Confirmations that overtake or refuse a rate change. Partition 0 is
  // paused by a cut while its start grant is still unconfirmed, so the start
  // confirmation arrives stale. Once resumed it must still raise to its
  // target. Partition 1 confirms its first raise with no_effect, which leaves
  // that raise unconfirmed, so no further raise may follow.
  task automatic run_confirm();
    int raises;
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd100;
    end
    tables.factor          = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget    = '{default: 10'd1023};
    tables.level_budget[1] = 10'd40;
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 200000;
    run_max                = 200000;
    reset_dut();

    // Start grant of partition 0 held in the engine until the cut has paused it
    eng_hold[0]   = 1'b1;
    forced_part   = 0;
    forced_mode   = TOGGLE_PLAIN;
    forced_target = 4;
    wait_live(0);
    forced_part = -1;
    while (!started[0]) begin
      tick();
    end
    fork
      pwr_request(1);
      begin
        while (n_pause == 0) begin
          tick();
        end
        tick(5);
        eng_hold[0] = 1'b0;
      end
    join
    if (!eng_paused[0]) begin
      fail("partition 0 not paused by the cut to 40");
    end
    pwr_request(0);
    tick(3000);
    if (n_resume == 0 || eng_paused[0] || eng_div[0] != 4) begin
      fail($sformatf("partition 0 paused %0d at divider %0d after its resume, model divider 4",
                     eng_paused[0], eng_div[0]));
    end

    // The first raise of partition 1 is refused
    eng_refuse[1] = 1'b1;
    forced_part   = 1;
    wait_live(1);
    forced_part = -1;
    raises = n_raise;
    while (eng_refuse[1]) begin
      tick();
      if (n_raise > raises + 1) begin
        break;
      end
    end
    tick(1000);
    if (n_raise != raises + 1 || eng_div[1] != DIV_MAX) begin
      fail($sformatf("partition 1 got %0d raises after a refused one, divider %0d",
                     n_raise - raises - 1, eng_div[1]));
    end
  endtask

  // Edge at which the first throttle of a cut is sampled, counting the first
  // edge that samples the request as edge 0. With load set, sessions 0 to 3
  // report UP_LOADED at edge 2, so their divider-16 prices are recomputed
  // while the cut is solved.
  task automatic cut_edge(int level, bit load, output int edge_seen);
    int throttles;
    edge_seen = -1;
    fork
      pwr_request(level);
      begin
        wait (pwr_req === 1'b1);
        throttles = n_throttle;
        for (int e = 0; e < 40; e++) begin
          tick();
          if (e == 0 && load) begin
            for (int p = 0; p < 4; p++) begin
              eng_load[p] = 1'b1;
            end
          end
          if (n_throttle != throttles) begin
            edge_seen = e;
            break;
          end
        end
      end
    join
  endtask

  // TOK-26: a cut is decided at edge 7 and its messages are sampled at edge
  // 8, also while prices are being recomputed
  task automatic run_cut_edge();
    int plain_edge;
    int load_edge;
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd60;
    end
    tables.factor          = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget    = '{default: 10'd1023};
    tables.level_budget[1] = 10'd300;
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 200000;
    run_max                = 200000;
    auto_load              = 1'b0;
    reset_dut();

    // Four sessions at divider 8 hold 4 x 120 tokens, and 300 throttles three
    for (int i = 0; i < 4; i++) begin
      forced_part   = i;
      forced_mode   = TOGGLE_PLAIN;
      forced_target = 8;
      wait_live(i);
      forced_part = -1;
      tick(20);
    end
    tick(2000);
    cut_edge(1, 1'b0, plain_edge);
    pwr_request(0);
    tick(2000);
    for (int i = 0; i < 4; i++) begin
      if (eng_div[i] != 8) begin
        fail($sformatf("partition %0d at divider %0d before the second cut", i, eng_div[i]));
      end
    end
    cut_edge(1, 1'b1, load_edge);
    $display("first throttle at edge %0d, with prices in flight at edge %0d", plain_edge, load_edge);
    if (plain_edge != 8 || load_edge != 8) begin
      fail($sformatf("first throttle at edges %0d and %0d, specified 8", plain_edge, load_edge));
    end
    tick(200);
  endtask

  // Shadow tables written while a commit is pending, from the cycle after
  // COMMIT_PENDING rises to past the earliest commit. The budget of level 7
  // is not the acknowledged one, so only the timing of the commit can change.
  task automatic run_commit_write();
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd60;
    end
    tables.factor       = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget = '{default: 10'd1023};
    tables.cap          = 10'd1023;
    tables.ramp_step    = 10'd1023;
    shadow              = tables;
    run_min             = 200000;
    run_max             = 200000;
    reset_dut();
    forced_part   = 0;
    forced_mode   = TOGGLE_PLAIN;
    forced_target = 8;
    wait_live(0);
    forced_part = -1;
    tick(500);
    for (int delay = 1; delay <= 12; delay++) begin
      automatic lhs_tables_t next = tables;
      automatic int          commits = n_commit;
      next.cap = (tables.cap == 10'd1023) ? 10'd1000 : 10'd1023;
      fork
        commit(next);
        begin
          wait (commit_pending === 1'b1);
          tick(delay);
          if (commit_pending) begin
            shadow.level_budget[7] <= shadow.level_budget[7] ^ 10'd1;
          end
        end
      join
      if (n_commit != commits + 1) begin
        fail($sformatf("commit with a write after %0d cycles not applied", delay));
      end
      tick(20);
    end
  endtask

  // TOK-8: a cut request raised around a commit is decided no earlier than
  // the sixth cycle after the commit is applied, and is then acknowledged as
  // soon as its held total fits. One session holds 120 tokens, so the cut to
  // 600 fits from its request. The request follows the rise of COMMIT_PENDING
  // by 0 to 10 cycles, so that the commit is applied before, inside and after
  // the decision window of the request.
  task automatic run_cut_commit();
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd60;
    end
    tables.factor          = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget    = '{default: 10'd1023};
    tables.level_budget[1] = 10'd600;
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 200000;
    run_max                = 200000;
    reset_dut();
    forced_part   = 0;
    forced_mode   = TOGGLE_PLAIN;
    forced_target = 8;
    wait_live(0);
    forced_part = -1;
    tick(500);
    for (int delay = 0; delay <= 10; delay++) begin
      automatic lhs_tables_t next = tables;
      automatic int          commits = n_commit;
      automatic int          cuts = n_cut;
      next.cap = (tables.cap == 10'd1023) ? 10'd1000 : 10'd1023;
      fork
        commit(next);
        begin
          wait (commit_pending === 1'b1);
          tick(delay);
          pwr_request(1);
        end
      join
      if (n_commit != commits + 1 || n_cut != cuts + 1) begin
        fail($sformatf("request %0d cycles after the commit: %0d commits and %0d cuts, model 1 and 1",
                       delay, n_commit - commits, n_cut - cuts));
      end
      pwr_request(0);
      tick(20);
    end
    $display("cuts decided late after a commit %0d of 11", n_late_cut);
    if (n_late_cut == 0) begin
      fail("no cut was decided late after a commit");
    end
  endtask

  // TOK-23: a throttle confirmation taken in the cycle that a pause of the
  // same session is issued confirms the newest SET_RATE sent, so it lowers
  // the holding and the covered divider. Partition 0 (base 100) and
  // partition 1 (base 8) run at divider 4 and hold 400 and 32 tokens. The cut
  // to 200 throttles both and fits once partition 0 confirms, while the
  // engine of partition 1 holds its throttle back. The cut to 104 pauses
  // partition 1, whose throttle is released so that its confirmation reaches
  // the token manager with the pause. Partition 0 then ends, the cut fits,
  // and a commit reprices partition 1 at its covered divider.
  task automatic run_throttle_pause();
    int slow_price;
    int fast_price;
    int done_count;
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd60;
    end
    tables.base[0]         = 10'd100;
    tables.base[1]         = 10'd8;
    tables.factor          = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget    = '{default: 10'd1023};
    tables.level_budget[1] = 10'd200;
    tables.level_budget[2] = 10'd104;
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 200000;
    run_max                = 200000;
    slow_price             = price(8, 8, DIV_MAX);
    fast_price             = price(8, 8, DIV_MIN);
    reset_dut();

    for (int i = 0; i < 2; i++) begin
      forced_part   = i;
      forced_mode   = TOGGLE_PLAIN;
      forced_target = DIV_MIN;
      wait_live(i);
      forced_part = -1;
      tick(20);
    end
    tick(2000);
    if (eng_div[0] != DIV_MIN || eng_div[1] != DIV_MIN || int'(held[1]) != fast_price) begin
      fail($sformatf("dividers %0d and %0d holding %0d before the cuts, model 4, 4 and %0d",
                     eng_div[0], eng_div[1], held[1], fast_price));
    end

    // Cut to 200, throttle of partition 1 held in its engine
    tick();
    eng_hold[1] = 1'b1;
    pwr_request(1);
    if (!(slowing[1] && newest_kind[1] == KIND_THROTTLE) || eng_div[0] != DIV_MAX) begin
      fail("cut to 200 did not leave a throttle of partition 1 unconfirmed");
    end
    tick(20);

    // Cut to 104. The pause is sampled at edge 8 (TOK-26), so the throttle is
    // released for the engine model to confirm at edge 7.
    done_count = n_done_with_send[1];
    fork
      pwr_request(2);
      begin
        wait (pwr_req === 1'b1);
        for (int e = 0; e < 9; e++) begin
          tick();
          if (e == 6) begin
            eng_hold[1] = 1'b0;
          end
          if (e == 7) begin
            eng_hold[1] = 1'b1;
          end
        end
        if (n_done_with_send[1] != done_count + 1 || newest_kind[1] != KIND_PAUSE) begin
          fail("throttle confirmation of partition 1 did not meet its pause");
        end
        tick(10);
        if (int'(held[1]) != slow_price) begin
          fail($sformatf("partition 1 holds %0d after its throttle confirmation, model %0d",
                         held[1], slow_price));
        end
        end_at[0] = cycle;
      end
    join

    // Repricing at the covered divider of partition 1, whose pause is still
    // unconfirmed
    begin
      automatic lhs_tables_t next = tables;
      automatic int          commits = n_commit;
      next.base[5] = 10'd61;
      commit(next);
      if (n_commit != commits + 1 || int'(held[1]) != slow_price) begin
        fail($sformatf("partition 1 holds %0d after the commit, model %0d", held[1], slow_price));
      end
    end

    // The pause is confirmed and, since 8 tokens fit 104, resumed
    begin
      automatic int resumes = n_resume;
      automatic int start   = cycle;
      eng_hold[1] = 1'b0;
      while (n_resume == resumes && cycle - start < 500) begin
        tick();
      end
      if (n_resume == resumes) begin
        fail("partition 1 not resumed after its pause");
      end
    end
    pwr_request(0);
    tick(2000);
    if (eng_paused[1] || eng_div[1] != DIV_MIN) begin
      fail($sformatf("partition 1 paused %0d at divider %0d after the cut ended, model divider 4",
                     eng_paused[1], eng_div[1]));
    end
  endtask

  `include "tb_pwr_paused_age.svh"
  `include "tb_pwr_memory.svh"
  `include "tb_pwr_zero_cost.svh"
  `include "tb_pwr_reserve_lower.svh"
  `include "tb_pwr_los.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    errors            = 0;
    cycle             = 0;
    acked_level       = 0;
    shown_level       = 0;
    req_edges         = 0;
    req_level         = 0;
    req_open          = 1'b0;
    req_decided       = 1'b0;
    commit_at         = -100;
    cut_window        = 1'b0;
    pwr_busy          = 1'b0;
    commit_busy       = 1'b0;
    admissions        = 0;
    fit_cycles        = 0;
    forced_part       = -1;
    forced_kind       = 1'b0;
    forced_mode       = 0;
    forced_launch     = 0;
    forced_target     = 16;
    random_traffic    = 1'b0;
    max_cut_latency   = 0;
    max_window_charge = 0;
    {n_admit, n_start, n_raise, n_throttle, n_pause, n_resume} = '0;
    {n_stall, n_commit, n_cut, n_rise, n_reset, n_late_cut, n_late_rise} = '0;
    n_memory   = 0;
    mem_raises = '{default: 0};
    n_done_with_send = '{default: 0};
    n_part_throttle  = '{default: 0};
    n_part_pause     = '{default: 0};
    quiet          = 1'b0;
    in_reset_check = 1'b0;
    resets         = $test$plusargs("resets");
    for (int p = 0; p < NUM_PART; p++) begin
      live[p]         = 1'b0;
      idle_until[p]   = 0;
      expect_held[p]  = 1'b0;
      expect_raise[p] = 1'b0;
      eng_hold[p]     = 1'b0;
      eng_refuse[p]   = 1'b0;
      eng_load[p]     = 1'b0;
    end
    auto_load = 1'b1;
    shadow_at = 0;

    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "random";
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 60000;
    end
    p_offer          = 20;
    p_memory         = 30;
    p_los            = 40;
    p_ready          = 90;
    iso_delay_max    = 60;
    p_stall          = 8;
    p_abort          = 2;
    max_engine_delay = 30;
    run_min          = 2000;
    run_max          = 12000;

    cfg             = '0;
    cfg.enable      = 1'b1;
    cfg.wait_bound  = 24'd3000;
    commit_pending  = 1'b0;
    pwr_req         = 1'b0;
    pwr_level       = '0;
    reserve_valid   = 1'b0;
    reserve_cost    = '0;

    case (scenario)
      "random": begin
        run_random();
      end
      "dr7": begin
        p_stall = 0;
        p_abort = 0;
        run_dr7();
      end
      "cut": begin
        p_stall = 0;
        p_abort = 0;
        run_cut();
      end
      "ramp": begin
        p_stall = 0;
        p_abort = 0;
        p_ready = 100;
        iso_delay_max = 0;
        run_ramp();
      end
      "reserve": begin
        p_stall = 0;
        p_abort = 0;
        run_reserve();
      end
      "reserve_lower": begin
        p_stall = 0;
        p_abort = 0;
        run_reserve_lower();
      end
      "confirm": begin
        p_stall = 0;
        p_abort = 0;
        run_confirm();
      end
      "commit_write": begin
        p_stall = 0;
        p_abort = 0;
        run_commit_write();
      end
      "cut_commit": begin
        p_stall = 0;
        p_abort = 0;
        run_cut_commit();
      end
      "paused_age": begin
        p_stall = 0;
        p_abort = 0;
        run_paused_age();
      end
      "cut_edge": begin
        p_stall = 0;
        p_abort = 0;
        p_ready = 100;
        run_cut_edge();
      end
      "throttle_pause": begin
        p_stall = 0;
        p_abort = 0;
        p_ready = 100;
        run_throttle_pause();
      end
      "memory": begin
        p_stall = 0;
        p_abort = 0;
        run_memory();
      end
      "los": begin
        p_stall = 0;
        p_abort = 0;
        p_ready = 100;
        run_los();
      end
      "zero_cost": begin
        p_stall = 0;
        p_abort = 0;
        p_ready = 100;
        run_zero_cost();
      end
      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase

    $display("admit %0d start %0d raise %0d throttle %0d pause %0d resume %0d stall %0d",
             n_admit, n_start, n_raise, n_throttle, n_pause, n_resume, n_stall);
    $display("commit %0d cut %0d rise %0d reset %0d longest cut %0d cycles, largest window charge %0d",
             n_commit, n_cut, n_rise, n_reset, max_cut_latency, max_window_charge);
    $display("confirmations taken with a newer SET_RATE %0d", n_done_with_send.sum());
    $display("cuts and rises decided late after a commit %0d %0d", n_late_cut, n_late_rise);
    if (resets && n_reset == 0) begin
      fail("no reset was applied");
    end

    // The checks above only count if the traffic reached them
    $display("memory sessions %0d, memory raises checked per divider %p", n_memory, mem_raises);
    if (scenario == "random") begin
      if (n_admit < 20 || n_raise < 20 || n_throttle == 0 || n_pause == 0 || n_resume == 0 ||
          n_stall == 0 || n_commit == 0 || n_cut == 0 || n_rise == 0 || n_memory < 5) begin
        fail("random traffic did not reach every kind of event");
      end
    end
    if (scenario == "cut" && (n_pause == 0 || n_throttle == 0 || n_resume == 0)) begin
      fail("cut scenario saw no pause, throttle or resume");
    end
    if ((scenario == "reserve" || scenario == "reserve_lower") && n_throttle == 0) begin
      fail("reservation throttled nothing");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "FATAL: %0d errors", errors);
    end
    $finish;
  end

endmodule

// =============================================================================
// lhs_tb_env.svh
// Agents, model, scoreboard and software of the testbench
// =============================================================================

class lhs_env;

  // ===========================================================================
  // Agents
  // ===========================================================================

  virtual lhs_sys_if    sys;
  lhs_apb_driver        apb;
  lhs_axi_mem           axi;
  lhs_pwr_model         pwr;
  lhs_ras_sink          ras;
  lhs_tap_driver        tap;
  lhs_part_model        parts[NUM_PART];
  lhs_part_func         funcs[NUM_PART];
  lhs_scoreboard        sb;
  lhs_ramp_monitor      ramp_ports;

  // ===========================================================================
  // Software's copy of the programmed state
  // ===========================================================================

  int unsigned          base[NUM_PART];
  int unsigned          mbase[NUM_PART];
  int unsigned          factor[NUM_MODES];
  int unsigned          los_factor[NUM_MODES];
  int unsigned          level_budget[NUM_LEVELS];
  int unsigned          cap;
  int unsigned          ramp_step;
  logic [NUM_PART-1:0]  cgroup[NUM_CGROUPS];
  int unsigned          wait_bound;
  logic [31:0]          ring_base;
  int unsigned          ring_size;
  int unsigned          ring_tail;
  logic [31:0]          alloc_ptr;

  // ===========================================================================
  // Run state
  // ===========================================================================

  longint unsigned      cycle;
  longint unsigned      watchdog_cycles;
  logic [63:0]          seed;
  int unsigned          next_id;
  bit                   sw_hold;
  int unsigned          sw_poll_gap;
  int unsigned          token_checks;
  int unsigned          token_max_seen;
  bit                   token_check_enable;
  bit                   reg_poll_enable;
  bit                   tables_changing;

  // Partitions that have been given a memory session with repair, so their
  // engine may hold an unverified-repair flag
  logic [NUM_PART-1:0]  repair_pushed = '0;

  // TOK-20 limits the ramp amounts of any 272 cycles, and its 16 extra
  // cycles cover the spread of the delay from grant to port (a full down
  // FIFO and the wait for a rate point). The cost at the ports, priced at
  // the dividers the partitions shift at, is therefore held to RAMP_STEP
  // within any 256 cycles with no further slack.
  localparam time     RAMP_WINDOW_PS = 256 * 3334;

  // The cost is evaluated 40 cycles behind, once every period that covers
  // the evaluated time has its exact divider and every gap is known to be
  // a pause or not (lhs_ramp_part).
  localparam time     RAMP_LAG_PS    = 40 * 3334;

  bit                   ramp_check;
  time                  ramp_t[$];
  int unsigned          ramp_c[$];
  time                  ramp_quiet_until;
  int unsigned          ramp_step_q;
  int unsigned          ramp_worst;

  int unsigned          pwr_acks;
  bit                   ack_timing_check;
  bit                   ack_reset_strict;
  int unsigned          reg_token_checks;

  // Partition edges come from the testbench module (part_rise and the
  // functions after it) instead of each model's own thread
  bit                   clocked_from_tb;
  bit                   ramp_clocked;

  function new(virtual lhs_sys_if sys, virtual lhs_apb_if apb_vif, virtual lhs_axi_if axi_vif,
               virtual lhs_pwr_if pwr_vif, virtual lhs_ras_if ras_vif, virtual lhs_tap_if tap_vif,
               virtual lhs_part_if part_vifs[NUM_PART], virtual lhs_tb_mem_if mem_vifs[NUM_PART]);
    int unsigned s;
    this.sys = sys;
    if (!$value$plusargs("MODEL_SEED=%d", s)) begin
      s = $urandom;
    end
    seed = tb_mix64(64'(s));
    apb  = new(apb_vif);
    axi  = new(axi_vif);
    pwr  = new(pwr_vif);
    ras  = new(ras_vif);
    tap  = new(tap_vif);
    sb   = new();
    ramp_ports = new(this, part_vifs, 2 * RAMP_LAG_PS);
    for (int p = 0; p < NUM_PART; p++) begin
      funcs[p] = new(p, seed);
      parts[p] = new(part_vifs[p], p, funcs[p]);
      parts[p].keep_loads = 1'b1;
      if (mem_vifs[p] != null) begin
        parts[p].attach_memory(mem_vifs[p]);
      end
      sb.parts[p] = parts[p];
      sb.axi      = axi;
    end
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) begin
      watchdog_cycles = 600000;
    end
    sw_poll_gap        = 200;
    token_check_enable = 1'b1;
    ramp_check         = 1'b1;
    alloc_ptr          = 32'h1000_0000;
    default_tables();
  endfunction

  // ===========================================================================
  // Defaults
  // ===========================================================================

  function void default_tables();
    for (int p = 0; p < NUM_PART; p++) begin
      base[p]  = 20 + (p * 7) % 40;
      mbase[p] = 16 + (p * 11) % 48;
    end
    factor[TOGGLE_PLAIN] = 8;
    factor[TOGGLE_HALF]  = 5;
    factor[TOGGLE_QUART] = 3;
    factor[TOGGLE_EIGHT] = 2;

    // LOS priced above LOC, for the unstaggered launch edge
    los_factor[TOGGLE_PLAIN] = 11;
    los_factor[TOGGLE_HALF]  = 7;
    los_factor[TOGGLE_QUART] = 4;
    los_factor[TOGGLE_EIGHT] = 3;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      level_budget[l] = 128 * (l + 1) - 1;
    end
    cap             = 1023;
    ramp_step       = 1023;
    wait_bound      = 200000;
    foreach (cgroup[g]) begin
      cgroup[g] = '0;
    end
    ring_base = 32'h0800_0000;
    ring_size = 64;
    ring_tail = 0;
  endfunction

  // 64-byte aligned blocks. Streams may cross 4 KB pages.
  function logic [31:0] alloc(int unsigned bytes);
    logic [31:0] a = alloc_ptr;
    alloc_ptr = (alloc_ptr + bytes + 32'h3f) & ~32'h3f;
    return a;
  endfunction

  // ===========================================================================
  // Start and end
  // ===========================================================================

  task start();
    apb.idle();
    pwr.idle();
    tap.idle();
    sys.part_clk_en = '1;
    fork
      axi.run();
      ras.run();
      watchdog();
      count_cycles();
      token_monitor();
      cgroup_monitor();
      reg_token_poll();
      pwr_timing();
      reserve_monitor();
      admission_monitor();
      cut_monitor();
      engine_reset_monitor();
    join_none
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int q = p;
      fork
        mem_port_monitor(q);
      join_none
    end
    if (clocked_from_tb) begin
      ramp_clocked = 1'b1;
    end else begin
      ramp_ports.start();
    end
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int q = p;
      if ($test$plusargs("NO_PART_MODELS")) begin
        break;
      end
      parts[q].clocked_from_tb = clocked_from_tb;
      fork
        parts[q].run();
      join_none
    end
    power_on_reset();
  endtask

  // Edges of partition p, called from the testbench module
  function void part_rise(int unsigned p);
    if (ramp_clocked) begin
      ramp_ports.parts[p].clock_rise();
    end
    parts[p].clock_rise();
  endfunction

  function void part_fall(int unsigned p);
    parts[p].clock_fall();
  endfunction

  function void part_settled(int unsigned p);
    parts[p].clock_settled();
  endfunction

  task count_cycles();
    forever begin
      @(posedge sys.clk_i);
      cycle++;
    end
  endtask

  task watchdog();
    forever begin
      @(posedge sys.clk_i);
      if (cycle > watchdog_cycles) begin
        $fatal(1, "watchdog: test still running after %0d central cycles", watchdog_cycles);
      end
    end
  endtask

  task finish(string name);
    repeat (200) @(posedge sys.clk_i);
    sb.final_check();
    sb.check_ras(ras);
    tb_info($sformatf("%s: %0d checks, %0d records, %0d loads, %0d port and %0d register token samples, %0d errors",
                      name, tb_checks, sb.records_checked, sb.loads_checked, token_checks,
                      reg_token_checks, tb_errors));
    los_summary(name);
    if (sb.mem_sessions) begin
      tb_info($sformatf("%s: %0d memory records and %0d memory session records checked", name,
                        sb.mem_records_checked, sb.mem_sessions_checked));
    end
    if (tb_errors == 0 && tb_checks > 0) begin
      $display("TEST PASSED");
    end else if (tb_checks == 0) begin
      $error("no check ran");
    end
    $finish;
  endtask

  function void los_summary(string name);
    int unsigned edges = 0;
    int unsigned exact = 0;
    int unsigned restarts = 0;
    int unsigned slow = 0;
    foreach (parts[p]) begin
      edges    += parts[p].launch_edges;
      exact    += parts[p].launch_exact;
      restarts += parts[p].launch_restarts + parts[p].launch_pauses;
      slow     += parts[p].slow_seen;
    end
    if (edges != 0 || slow != 0) begin
      tb_info($sformatf("%s: %0d launch edges, %0d launch periods timed exactly, %0d restarted, %0d slow nodes seen late",
                        name, edges, exact, restarts, slow));
    end
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  // The resets are asserted from time zero in scan mode (lhs_sys_if). Each
  // then rises for a few picoseconds and falls again, so a simulator that
  // makes no edge at time zero still sees every asynchronous reset fall. Scan
  // mode ends with the resets asserted, at least 900 ps before the first
  // rising edge of any clock.
  task power_on_reset();
    sys.rst_n      = 1'b1;
    sys.trst_n     = 1'b1;
    tap.vif.trst_n = 1'b1;
    sys.part_rst_n = '1;
    sys.part_por_n = '1;
    #(4);
    sys.rst_n      = 1'b0;
    sys.trst_n     = 1'b0;
    tap.vif.trst_n = 1'b0;
    sys.part_rst_n = '0;
    sys.part_por_n = '0;
    #(4);
    sys.test_en = 1'b0;
    repeat (10) @(posedge sys.clk_i);
    #(211);
    tap.vif.trst_n <= 1'b1;
    sys.part_por_n = '1;
    sys.part_rst_n = '1;
    @(posedge sys.clk_i);
    #(97);
    sys.rst_n = 1'b1;
    repeat (4) @(posedge sys.clk_i);
  endtask

  // Central reset for a number of cycles. The caller's next APB access
  // starts in the first cycle after the reset ends.
  task central_reset(int unsigned cycles);
    @(posedge sys.clk_i);
    #(100);
    sys.rst_n = 1'b0;
    repeat (cycles) @(posedge sys.clk_i);
    sys.rst_n <= 1'b1;
  endtask

  task engine_reset(int unsigned p, int unsigned cycles);
    @(posedge sys.part_clk_i[p]);
    #(50);
    sys.part_rst_n[p] = 1'b0;
    repeat (cycles) @(posedge sys.part_clk_i[p]);
    sys.part_rst_n[p] <= 1'b1;
  endtask

  task por_reset(int unsigned p, int unsigned cycles);
    @(posedge sys.part_clk_i[p]);
    #(50);
    sys.part_por_n[p] = 1'b0;
    sys.part_rst_n[p] = 1'b0;
    repeat (cycles) @(posedge sys.part_clk_i[p]);
    sys.part_por_n[p] <= 1'b1;
    sys.part_rst_n[p] <= 1'b1;
  endtask

  // ===========================================================================
  // Budget
  // ===========================================================================

  function int unsigned budget_of(int unsigned level);
    return (level_budget[level] < cap) ? level_budget[level] : cap;
  endfunction

  // factor[launch][mode] of MODE_FACTOR entry 4 x launch + mode
  function int unsigned factor_of(launch_e l, toggle_mode_e m);
    return (l == LAUNCH_LOS) ? los_factor[m] : factor[m];
  endfunction

  // TOK-2: before UP_LOADED the price takes at least the LOC plain factor
  function int unsigned load_factor(launch_e l, toggle_mode_e m);
    int unsigned f = factor_of(l, m);
    return (f > factor[TOGGLE_PLAIN]) ? f : factor[TOGGLE_PLAIN];
  endfunction

  function int unsigned session_cost(lhs_session s, int unsigned div);
    if (s.is_memory()) begin
      return lhs_ref_model::mem_cost(mbase[s.part], div);
    end
    return lhs_ref_model::cost(base[s.part], factor_of(s.launch, s.mode), div);
  endfunction

  // TOK-3: start cost of a command
  function int unsigned start_cost(lhs_session s);
    if (s.is_memory()) begin
      return lhs_ref_model::mem_cost(mbase[s.part], DIV_MAX);
    end
    return lhs_ref_model::cost(base[s.part], load_factor(s.launch, s.mode), DIV_MAX);
  endfunction

  // Cost drawn at the partition ports: every partition that shifted within
  // its last shift period is priced at its measured divider, and a memory
  // session at the divider that its operation rate allows.
  function int unsigned port_cost();
    int unsigned total = 0;
    for (int p = 0; p < NUM_PART; p++) begin
      lhs_part_model pm = parts[p];
      if (pm.cur_sess != null && pm.cur_sess.is_memory()) begin
        int unsigned d = pm.steps.div_now(pm.cycle);
        if (d != 0 && !mem_after_request()) begin
          total += session_cost(pm.cur_sess, d);
        end
      end else if (pm.cur_sess != null && pm.shifting_run && pm.shift_period >= DIV_MIN
          && pm.cycle - pm.last_shift_cycle <= longint'(pm.shift_period)) begin
        int unsigned d = (pm.shift_period > DIV_MAX) ? DIV_MAX : pm.shift_period;
        total += session_cost(pm.cur_sess, d);
      end
    end
    return total;
  endfunction

  // A memory step's divider is known only once the next step starts, and a
  // throttle or pause shows only after the owed idle cycles of the step
  // before it. For MEM_GRACE_CYCLES after a budget request the draw of a
  // memory session therefore has no lower bound above 0 and is left out of
  // this check. The cut latency tests measure that time exactly.
  localparam int unsigned MEM_GRACE_CYCLES = 80 + 48;

  function bit mem_after_request();
    return pwr.history.size() != 0 && $time - pwr.history[$].t_req <= MEM_GRACE_CYCLES * 1700;
  endfunction

  // The allowed cost is the acknowledged budget, or the budget of a pending
  // cut once 64 partition cycles have passed since the request. The monitor
  // learns a new divider only when group 15 shifts, so 16 more cycles are
  // allowed: 80 cycles of at most 1,700 ps.
  task token_monitor();
    forever begin
      int unsigned allowed;
      int unsigned now;
      @(posedge sys.clk_i);
      if (!token_check_enable || !pwr.started) begin
        continue;
      end
      allowed = budget_of(pwr.level_acked);
      if (tables_changing) begin
        allowed = 1023;
      end
      if (pwr.in_request && budget_of(pwr.level_req) < allowed && pwr.history.size() > 0
          && $time - pwr.history[$].t_req > 80 * 1700) begin
        allowed = budget_of(pwr.level_req);
      end
      now = port_cost();
      token_checks++;
      ramp_step_check($time - RAMP_LAG_PS, ramp_ports.cost_at($time - RAMP_LAG_PS),
                      ramp_ports.cost_hi_at($time - RAMP_LAG_PS));
      if (now > token_max_seen) begin
        token_max_seen = now;
      end
      tb_check(now <= allowed,
               $sformatf("TOK: cost drawn at the partition ports %0d above the budget %0d", now, allowed));
    end
  endtask

  // Register view of the tokens: the held total never exceeds the
  // acknowledged budget, and the acknowledged budget is the table's value for
  // the level the power controller last saw acknowledged.
  task reg_token_poll();
    forever begin
      logic [31:0] held;
      logic [31:0] budget;
      bit          e1;
      bit          e2;
      int unsigned requests;
      bit          quiet;
      repeat (tb_range(50, 400)) @(posedge sys.clk_i);
      if (!reg_poll_enable || sys.rst_n !== 1'b1) begin
        continue;
      end
      requests = pwr.history.size();
      quiet    = pwr.started && !pwr.in_request;
      apb.read(R_BUDGET, budget, e1);
      apb.read(R_HELD_TOTAL, held, e2);
      if (e1 || e2 || sys.rst_n !== 1'b1) begin
        continue;
      end
      reg_token_checks++;
      tb_check(held[17:0] <= budget[25:16],
               $sformatf("TOK: HELD_TOTAL %0d above the acknowledged budget %0d", held[17:0], budget[25:16]));
      if (quiet && !pwr.in_request && requests == pwr.history.size() && !tables_changing) begin
        tb_check(budget[25:16] == 10'(budget_of(pwr.level_acked)),
                 $sformatf("TOK: BUDGET.ACKED %0d, level %0d gives %0d", budget[25:16], pwr.level_acked,
                           budget_of(pwr.level_acked)));
      end
    end
  endtask

  // ===========================================================================
  // Ramp
  // ===========================================================================

  // A commit reprices sessions without a grant (TOK-20) and a central reset
  // starts the allowance afresh, so the window restarts after either. The
  // window keeps the highest price that a point may have had and the rise is
  // taken from the lowest, which differ only for memory sessions.
  function void ramp_step_check(time t, int unsigned now, int unsigned now_hi);
    int unsigned rise;
    if (sys.rst_n !== 1'b1 || tables_changing || ramp_step != ramp_step_q) begin
      ramp_step_q      = ramp_step;
      ramp_quiet_until = $time;
    end
    if (t <= ramp_quiet_until) begin
      ramp_t.delete();
      ramp_c.delete();
      return;
    end

    // Lowest cost of the window at the front
    while (ramp_c.size() != 0 && ramp_c[$] >= now_hi) begin
      void'(ramp_t.pop_back());
      void'(ramp_c.pop_back());
    end
    ramp_t.push_back(t);
    ramp_c.push_back(now_hi);
    while (ramp_t[0] + RAMP_WINDOW_PS < t) begin
      void'(ramp_t.pop_front());
      void'(ramp_c.pop_front());
    end
    rise = (now > ramp_c[0]) ? now - ramp_c[0] : 0;
    if (rise > ramp_worst) begin
      ramp_worst = rise;
    end
    if (!ramp_check) begin
      return;
    end
    tb_check(rise <= ramp_step,
             $sformatf("TOK-20: cost at the ports rose from %0d at %0t to %0d at %0t, above RAMP_STEP %0d",
                       ramp_c[0], ramp_t[0], now, t, ramp_step));

    // One report for each rise
    if (rise > ramp_step) begin
      ramp_t.delete();
      ramp_c.delete();
    end
  endfunction

  // TOK-6, TOK-8: acknowledge timing in central edges, counting the first
  // edge that samples the request (or its fall) as edge 0. A rise is
  // acknowledged at edge 3 and first sampled high at edge 4 (TOK-6). The
  // acknowledge falls at edge 2 and is first sampled low at edge 3 (TOK-8).
  // RST-1: pwr_ack_o is low while rst_ni is low, checked from the fourth
  // edge of a reset, or from the first with ack_reset_strict set. A request
  // still high when the reset ends is a new request, and its timing is not
  // counted from an edge before the internal reset is released.
  task pwr_timing();
    longint unsigned e_req;
    longint unsigned e_low;
    bit              req_seen;
    bit              ack_seen;
    bit              low_seen;
    bit              is_rise;
    bit              after_reset;
    longint unsigned edge_n;
    int unsigned     rst_edges;
    forever begin
      @(posedge sys.clk_i);
      edge_n++;
      if (sys.rst_n !== 1'b1) begin
        rst_edges++;
        if (ack_reset_strict || rst_edges >= 4) begin
          tb_check(pwr.vif.ack === 1'b0,
                   $sformatf("RST-1: pwr_ack_o not low at rising edge %0d of the central reset", rst_edges));
        end
        req_seen    = 1'b0;
        ack_seen    = 1'b0;
        low_seen    = 1'b0;
        after_reset = 1'b1;
        continue;
      end
      rst_edges = 0;
      if (pwr.vif.req === 1'b1 && !req_seen) begin
        req_seen = 1'b1;
        e_req    = edge_n;
        is_rise  = budget_of(pwr.vif.level) >= budget_of(pwr.level_acked);
      end
      if (pwr.vif.ack === 1'b1 && req_seen && !ack_seen) begin
        ack_seen = 1'b1;
        pwr_acks++;
        if (is_rise && ack_timing_check && !after_reset) begin
          tb_check(edge_n - e_req == 4,
                   $sformatf("TOK-6: rise acknowledged %0d edges after the request was sampled, expected 4",
                             edge_n - e_req));
        end
      end
      if (pwr.vif.ack === 1'b1 && !req_seen) begin
        tb_error("TOK: pwr_ack_o high without a request");
      end
      if (pwr.vif.req === 1'b0 && ack_seen && !low_seen) begin
        low_seen = 1'b1;
        e_low    = edge_n;
      end
      if (pwr.vif.ack === 1'b0 && low_seen) begin
        tb_check(!ack_timing_check || edge_n - e_low == 3,
                 $sformatf("TOK-8: acknowledge fell %0d edges after the request fell, expected 3",
                           edge_n - e_low));
        req_seen    = 1'b0;
        ack_seen    = 1'b0;
        low_seen    = 1'b0;
        after_reset = 1'b0;
      end
      if (pwr.vif.req === 1'b0 && !req_seen) begin
        after_reset = 1'b0;
      end
    end
  endtask

  // TOK-15, TOK-16: a reservation is possible while a queued command has
  // waited WAIT_BOUND cycles (it is aged, TOK-12), or while a session that has
  // shifted has not shifted for WAIT_BOUND cycles (paused by a cut or a
  // stall). A reservation throttles running sessions as a cut would (TOK-27),
  // so every session live meanwhile may count throttles in its record.
  task reserve_monitor();
    int unsigned     last_count[NUM_PART];
    longint unsigned last_shift[NUM_PART];
    forever begin
      bit possible;
      @(posedge sys.clk_i);
      possible = 1'b0;
      for (int p = 0; p < NUM_PART; p++) begin
        lhs_session s = parts[p].cur_sess;
        if (parts[p].shifts[0] + parts[p].steps.ops != last_count[p]) begin
          last_count[p] = parts[p].shifts[0] + parts[p].steps.ops;
          last_shift[p] = cycle;
        end
        if (s != null && s.started && !s.ended
            && (parts[p].shifts[0] != s.base_shifts || parts[p].steps.ops != s.base_mem_ops)
            && cycle - last_shift[p] >= longint'(wait_bound)) begin
          possible = 1'b1;
        end
        foreach (sb.pending[p][i]) begin
          if (!sb.pending[p][i].started && sb.pending[p][i].t_push != 0
              && cycle - sb.pending[p][i].c_push >= longint'(wait_bound)) begin
            possible = 1'b1;
          end
        end
      end
      if (possible) begin
        foreach (sb.pending[p]) begin
          foreach (sb.pending[p][i]) begin
            sb.pending[p][i].reserve_seen = 1'b1;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Memory sessions at the ports
  // ===========================================================================

  // Budget falls and commits, the events on which lhs_pwr may throttle or
  // pause a session (TOK-25, TOK-30)
  task cut_monitor();
    int unsigned seen = 0;
    forever begin
      @(posedge sys.clk_i);
      while (seen < pwr.history.size()) begin
        lhs_pwr_event ev = pwr.history[seen];
        if (budget_of(ev.level) < budget_of(ev.prev_level)) begin
          sb.cut_times.push_back(ev.t_req);
          note_rate_event(ev.t_req);
        end
        seen++;
      end
      if (apb.vif.psel === 1'b1 && apb.vif.penable === 1'b1 && apb.vif.pready === 1'b1
          && apb.vif.pwrite === 1'b1 && apb.vif.paddr == APB_ADDR_W'(R_COMMIT) && apb.vif.pwdata[0] === 1'b1) begin
        sb.cut_times.push_back($time);
        note_rate_event($time);
      end
    end
  endtask

  function void note_rate_event(time t);
    foreach (parts[p]) begin
      parts[p].rate_event_t = t;
    end
  endfunction

  // Collar cycle of every engine reset, power-on resets included
  task engine_reset_monitor();
    logic [NUM_PART-1:0] prev = sys.part_rst_n;
    forever begin
      @(sys.part_rst_n);
      for (int p = 0; p < NUM_PART; p++) begin
        if (prev[p] === 1'b1 && sys.part_rst_n[p] !== 1'b1 && parts[p].collar != null) begin
          sb.reset_cycles[p].push_back(parts[p].collar.cycle);
        end
      end
      prev = sys.part_rst_n;
    end
  endtask

  // The memory port of each memory session from the rise of mem_en_o to its
  // fall. A periodic run, which the scoreboard meets only at its record,
  // gets its scope at the rise, back-dated by 200 central cycles to cover
  // a cut whose rate crosses with the start grant.
  task mem_port_monitor(int unsigned p);
    lhs_part_model pm = parts[p];
    lhs_mem_scope  scope;
    lhs_session    s;
    if (pm.mvif == null || pm.collar == null) begin
      return;
    end
    forever begin
      @(pm.mvif.mem_en_o);
      if (pm.mvif.mem_en_o === 1'b1 && scope == null && pm.cur_sess != null && pm.cur_sess.is_memory()) begin
        s     = pm.cur_sess;
        scope = sb.scope_of(s);
        if (scope == null) begin
          scope        = sb.scope_of(s, 1'b1);
          scope.t_open = ($time > 200 * 3334) ? $time - 200 * 3334 : 0;
        end
        if (scope.stopped) begin
          scope = null;
        end
      end else if (pm.mvif.mem_en_o !== 1'b1 && scope != null) begin
        scope.stopped    = 1'b1;
        scope.t_stop     = $time;
        scope.stop_cycle = pm.collar.cycle;
        scope.ops        = pm.steps.ops - s.base_mem_ops;
        scope.writes     = pm.collar.rep_q.size() - s.rep_base;
        scope.last_op    = longint'(pm.steps.last_op) + longint'(pm.collar.cycle) - longint'(pm.cycle);
        scope            = null;
      end
    end
  endtask

  // ===========================================================================
  // Admission order
  // ===========================================================================

  // Within a partition, a younger command whose start cost fits goes ahead
  // of an older one that does not (TOK-13), and a memory session's start
  // cost differs from a logic session's. The sessions of a partition
  // therefore run in the order in which their descriptors are first read,
  // which may differ from the push order. An admitted session moves ahead
  // of every queued one in the partition model and in the scoreboard.
  task admission_monitor();
    forever begin
      @(posedge sys.clk_i);
      while (axi.ar_addrs.size() != 0) begin
        logic [AXI_ADDR_W-1:0] a = axi.ar_addrs.pop_front();
        for (int p = 0; p < NUM_PART; p++) begin
          note_admission(p, a);
        end
      end
    end
  endtask

  function void note_admission(int unsigned p, logic [AXI_ADDR_W-1:0] a);
    lhs_session s;
    int         at;
    int         ahead;
    at = -1;
    foreach (parts[p].sess_q[i]) begin
      if (parts[p].sess_q[i].desc_addr == a && !parts[p].sess_q[i].admitted) begin
        at = i;
      end
    end
    if (at < 0) begin
      return;
    end
    s = parts[p].sess_q[at];
    s.admitted = 1'b1;
    ahead = 0;
    while (ahead < parts[p].sess_q.size() && parts[p].sess_q[ahead].admitted && ahead != at) begin
      ahead++;
    end
    if (ahead < at) begin
      parts[p].sess_q.delete(at);
      parts[p].sess_q.insert(ahead, s);
    end
    at = -1;
    foreach (sb.pending[p][i]) begin
      if (sb.pending[p][i] == s) begin
        at = i;
      end
    end
    ahead = 0;
    while (ahead < sb.pending[p].size() && sb.pending[p][ahead].admitted && ahead != at) begin
      ahead++;
    end
    if (at > ahead) begin
      sb.pending[p].delete(at);
      sb.pending[p].insert(ahead, s);
    end
  endfunction

  // ===========================================================================
  // Conflict groups
  // ===========================================================================

  // A partition runs from its quiesce request until its reset pulse, which
  // lies inside the time it is active.
  task cgroup_monitor();
    forever begin
      logic [NUM_PART-1:0] running;
      @(posedge sys.clk_i);
      for (int p = 0; p < NUM_PART; p++) begin
        running[p] = parts[p].running;
      end
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        if ($countones(running & cgroup[g]) > 1) begin
          tb_error($sformatf("conflict group %0d: partitions %h run together", g, running & cgroup[g]));
        end
      end
    end
  endtask

  // ===========================================================================
  // Sessions
  // ===========================================================================

  // Writes the session's memory image and its expected results
  function void prepare(lhs_session s);
    lhs_desc_t d;
    if (s.is_memory()) begin
      prepare_memory(s);
      return;
    end
    s.id         = next_id++;
    s.desc_addr  = alloc(DESC_BYTES);
    s.seed_addr  = alloc((s.seeds.size() + 1) * 8);
    s.mask_addr  = alloc((s.masks.size() + 1) * 32);
    s.cover_x(funcs[s.part].x_chains());
    lhs_ref_model::predict(s, funcs[s.part]);
    s.expect_addr = alloc((s.exp_windows.size() + 1) * 8);
    s.expected    = new[s.exp_windows.size()];
    foreach (s.expected[i]) begin
      s.expected[i] = s.exp_windows[i];
    end
    if (s.corrupt_window >= 0 && s.corrupt_window < s.expected.size()) begin
      s.expected[s.corrupt_window] ^= 64'h1 << ($urandom % 64);
      s.exp_status = STATUS_FAIL;
    end else begin
      s.corrupt_window = -1;
      s.exp_status     = s.exp_flush_pass ? STATUS_PASS : STATUS_FAIL;
    end
    if (s.los_refused()) begin
      s.corrupt_window = -1;
      s.exp_status     = STATUS_BAD_DESCRIPTOR;
    end
    if (s.want_status >= 0) begin
      s.exp_status = status_e'(s.want_status);
    end
    s.exp_record = 1'b1;
    if (s.exp_x_leak) begin
      tb_error($sformatf("session %0d: an X source reaches the compactor unmasked, test setup", s.id));
    end
    d = s.descriptor();
    for (int w = 0; w < DESC_WORDS; w++) begin
      axi.write64(s.desc_addr + 32'(w * 8), d[w*64+:64]);
    end
    foreach (s.seeds[i]) begin
      axi.write64(s.seed_addr + 32'(i * 8), s.seeds[i]);
    end
    foreach (s.masks[i]) begin
      for (int b = 0; b < MASK_BEATS; b++) begin
        axi.write64(s.mask_addr + 32'(i * 32 + b * 8), s.masks[i][b*64+:64]);
      end
    end
    foreach (s.expected[i]) begin
      axi.write64(s.expect_addr + 32'(i * 8), s.expected[i]);
    end
  endfunction

  // A 64-byte aligned block that starts page_offset bytes below a 4 KB
  // boundary, so the descriptor's reads must split there
  function logic [31:0] alloc_page_end(int unsigned bytes, int unsigned page_offset);
    logic [31:0] a;
    alloc_ptr = ((alloc_ptr + 32'hfff) & ~32'hfff) + 32'h1000;
    a         = alloc_ptr - 32'(page_offset);
    alloc_ptr = (a + bytes + 32'h3f) & ~32'h3f;
    return a;
  endfunction

  // Memory descriptor into memory, memories of the partition and the
  // reference model's prediction. The memories are taken from the session
  // or, when it has none, built fault-free from the descriptor.
  function void prepare_memory(lhs_session s);
    s.id = next_id++;
    if (s.mmodels.size() == 0) begin
      s.mdesc.models(s.mmodels, tb_rand64());
    end
    s.mdesc.words(s.mdesc_words);
    if (s.page_offset != 0) begin
      s.desc_addr = alloc_page_end(s.mdesc_words.size() * 8, s.page_offset);
    end else begin
      s.desc_addr = alloc(s.mdesc_words.size() * 8);
    end
    foreach (s.mdesc_words[w]) begin
      axi.write64(s.desc_addr + 32'(w * 8), s.mdesc_words[w]);
    end
    s.mref = new(s.mdesc);
    foreach (s.mmodels[i]) begin
      s.mref.add_memory(s.mmodels[i]);
    end
    if (s.mdesc.violation == MDV_NONE) begin
      s.mref.run();
      s.exp_status = s.mref.session_pass() ? STATUS_PASS : STATUS_FAIL;
    end else begin
      s.exp_status = STATUS_BAD_DESCRIPTOR;
    end
    if (s.want_status >= 0) begin
      s.exp_status = status_e'(s.want_status);
    end
    s.exp_record = 1'b1;
  endfunction

  // Partition model set-up and scoreboard entry, then the queue push
  task launch(lhs_session s);
    prepare(s);
    launch_prepared(s);
  endtask

  // Queue push of a prepared session that is never admitted
  task push_only(lhs_session s);
    bit err;
    push_cmd(s, err);
    tb_check(!err, $sformatf("queue push of session %0d refused", s.id));
  endtask

  // Clocks of partitions without a session may be stopped. A clock runs
  // again from the push of a session for its partition on.
  task keep_clocks(logic [NUM_PART-1:0] mask);
    repeat (200) @(posedge sys.clk_i);
    for (int p = 0; p < NUM_PART; p++) begin
      if (parts[p].vif.quiesce_req !== 1'b0 || parts[p].vif.quiesce_ack !== 1'b0
          || sb.pending[p].size() != 0) begin
        mask[p] = 1'b1;
      end
    end
    sys.part_clk_en = mask;
  endtask

  task launch_prepared(lhs_session s);
    bit err;
    sys.part_clk_en[s.part] = 1'b1;
    parts[s.part].sess_q.push_back(s);
    sb.expect_session(s);
    if (s.is_memory()) begin
      void'(sb.scope_of(s, 1'b1));
      repair_pushed[s.part] = repair_pushed[s.part] | s.mdesc.repair;
    end
    s.t_push = $time;
    s.c_push = cycle;
    tb_info($sformatf("push session %0d: %s", s.id, s.describe()));
    push_cmd(s, err);
    tb_check(!err, $sformatf("queue push of session %0d refused", s.id));
  endtask

  // ===========================================================================
  // Software: record ring service
  // ===========================================================================

  task drain_ring();
    logic [31:0] head;
    bit          moved;
    read_ring_head(head);
    moved = 1'b0;
    while (ring_tail != int'(head) % ring_size && sys.rst_n) begin
      lhs_record_t rec;
      logic [31:0] a = ring_base + 32'(ring_tail * RECORD_BYTES);
      for (int b = 0; b < RECORD_BEATS; b++) begin
        rec[b*64+:64] = axi.read64(a + 32'(b * 8));
      end

      // MEM-22: a slot whose write failed holds stale data, so the record
      // is taken from the failed write itself
      if (axi.last_write.exists(a) && axi.last_write[a].resp != AXI_RESP_OKAY) begin
        for (int b = 0; b < RECORD_BEATS; b++) begin
          rec[b*64+:64] = axi.last_write[a].data[b];
        end
        sb.lost.push_back(rec);
        sb.lost_slot.push_back(ring_tail);
        axi.last_write.delete(a);
      end
      sb.rate_changes = pwr.history.size() > 1;
      sb.check_record(rec, a, ring_tail);
      ring_tail = (ring_tail + 1) % ring_size;
      moved     = 1'b1;
    end
    if (moved) begin
      write_ring_tail(ring_tail);
    end
  endtask

  // Waits until every expected record has arrived
  task wait_records(longint unsigned max_cycles);
    longint unsigned start = cycle;
    while (sb.outstanding() != 0) begin
      repeat (sw_poll_gap) @(posedge sys.clk_i);
      if (!sw_hold) begin
        drain_ring();
      end
      if (cycle - start > max_cycles) begin
        tb_error($sformatf("%0d records still missing after %0d cycles", sb.outstanding(), max_cycles));
        break;
      end
    end
  endtask

  `include "lhs_tb_regs.svh"

endclass

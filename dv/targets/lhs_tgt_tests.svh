// =============================================================================
// lhs_tgt_tests.svh
// Power targets and token corner cases at the top level
// =============================================================================

class lhs_tgt_test extends lhs_test_mem;

  localparam time CENTRAL_PS  = 3334;
  localparam time PART_PS     = 1660;
  localparam int  PAUSE_GAP   = 48;

  // A command counts as aged once it has waited this many cycles past
  // WAIT_BOUND, which covers the push and the wait for its descriptor read
  localparam int  AGED_MARGIN = 100;

  lhs_tgt_ports ports;

  // Stop flags of the forked cut-latency loops. Verilator hands a task's
  // local variable to a join_none process as a copy when the process only
  // reads it, so a flag set later by the task would never stop the loop.
  bit           stop_traffic;
  bit           stop_eval;
  bit           mem_traffic;
  int unsigned  mem_cuts;

  // LOS sessions in the traffic of the cut latency and utilization runs
  bit           los_traffic;
  int unsigned  los_cuts;
  int unsigned  los_sessions;

  function new(lhs_env env, string name);
    super.new(env, name);
    ports = new(env);
  endfunction

  static function lhs_tgt_test make(string name, lhs_env env);
    lhs_tgt_test t;
    case (name)
      "cut_latency",
      "cut_latency_mem",
      "cut_latency_los",
      "mem_rate",
      "utilization",
      "utilization_los",
      "ramp_release",
      "ramp_window",
      "flush_price",
      "stall_raise",
      "resume_bound",
      "aged_cgroup": begin
        t = new(env, name);
        return t;
      end
      default: return null;
    endcase
  endfunction

  virtual task run();
    ports.start();
    case (name)
      "cut_latency",
      "cut_latency_mem",
      "cut_latency_los": run_cut_latency();
      "mem_rate":     run_mem_rate();
      "utilization",
      "utilization_los": run_utilization();
      "ramp_release": run_ramp_release();
      "ramp_window":  run_ramp_window();
      "flush_price":  run_flush_price();
      "stall_raise":  run_stall_raise();
      "resume_bound": run_resume_bound();
      "aged_cgroup":  run_aged_cgroup();
      default:        tb_error($sformatf("no test %s", name));
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task start_tables();
    env.program_all();
    env.pwr.request(NUM_LEVELS - 1);
    env.reg_poll_enable = 1'b1;
    env.keep_clocks('0);
  endtask

  function lhs_session make_session(int unsigned part, toggle_mode_e mode, int unsigned len,
                                    int unsigned patterns, int unsigned div, bit flush, bit reseed);
    lhs_session s = new();
    s.max_len      = len;
    s.max_patterns = (patterns > 64) ? 64 : patterns;
    if (!s.randomize() with {
          part == local::part;
          mode == local::mode;
          chain_len == local::len;
          target_div == local::div;
          mask_mode == MASK_NONE;
          reseed == local::reseed;
          flush == local::flush;
          x_enable == 0;
        }) begin
      tb_error("session randomization failed");
    end
    if (patterns != int'(s.pattern_count)) begin
      s.pattern_count = PATTERN_W'(patterns);
      s.size_arrays();
    end
    return s;
  endfunction

  // Sample time of a register read that has just returned
  function time read_time();
    return $time - CENTRAL_PS;
  endfunction

  function real to_central(time t);
    return real'(t) / real'(CENTRAL_PS);
  endfunction

  // ===========================================================================
  // Target: active cost under the new budget within 64 partition cycles
  // ===========================================================================

  // Cuts are timed from the start of a capture window of a running
  // partition, while the down links carry per-pattern seeds. Each cut is
  // judged until the next request. Latencies are counted in cycles of the
  // fastest partition clock (1,660 ps), so the figure is never flattered.
  // In cut_latency_mem the even partitions run memory sessions, and cuts
  // are also timed from the first operation of an address step.
  // A memory session is priced at the slowest divider that its operation
  // rate at the ports allows.
  task run_cut_latency();
    int unsigned     num_cuts;
    int unsigned     cuts;
    time             worst;
    int unsigned     worst_cut;
    int unsigned     acting;
    int unsigned     offsets[17];
    time             exceed_end[$];
    time             t_req[$];
    int unsigned     budget[$];

    if (!$value$plusargs("CUTS=%d", num_cuts)) begin
      num_cuts = 14;
    end
    mem_traffic = name == "cut_latency_mem";
    los_traffic = name == "cut_latency_los";
    for (int l = 0; l < NUM_LEVELS - 1; l++) begin
      env.level_budget[l] = 40 + 140 * l;
    end
    env.level_budget[NUM_LEVELS - 1] = 1023;
    env.wait_bound = 4000;
    env.sb.strict_timing = 1'b0;
    env.axi.lat_max      = 40;
    start_tables();

    // Traffic on 12 partitions, short chains and per-pattern seeds
    fork
      while (!stop_traffic) begin
        for (int p = 0; p < 12; p++) begin
          if (env.sb.pending[p].size() == 0 && !stop_traffic && mem_traffic && p % 2 == 0) begin
            lhs_session s = random_mem_session(p, 3, 8);
            s.target_div = DIV_W'(tb_range(4, 8));
            env.launch(s);
          end else if (env.sb.pending[p].size() == 0 && !stop_traffic) begin
            lhs_session s = new();
            s.max_len      = 8;
            s.max_patterns = 48;
            if (!s.randomize() with {
                  part == p;
                  target_div inside {[4:8]};
                  pattern_count >= 16;
                  reseed == 1;
                  flush == 0;
                }) begin
              tb_error("session randomization failed");
            end
            if (los_traffic && tb_chance(60)) begin
              s.set_launch(LAUNCH_LOS);
              los_sessions++;
            end
            env.launch(s);
          end
        end
        repeat (100) @(posedge env.sys.clk_i);
        env.drain_ring();
      end
    join_none

    // Evaluation one partition cycle at a time, 24 cycles behind, so every
    // period that covers the evaluated time has its exact divider. Times
    // inside an open LOS launch period wait until its launch edge.
    fork
      begin
        time te = 0;
        while (!stop_eval) begin
          time limit;
          #(PART_PS);
          if (te == 0) begin
            te = $time - 24 * PART_PS;
          end
          limit = ports.settled($time - 24 * PART_PS);
          ports.keep_from(te - 64 * PART_PS);
          while (te <= limit) begin
            int c = -1;
            for (int i = t_req.size() - 1; i >= 0; i--) begin
              if (t_req[i] <= te) begin
                c = i;
                break;
              end
            end
            if (c >= 0 && budget[c] != '1 && ports.active_cost(te) > budget[c]) begin
              exceed_end[c] = te + PART_PS;
            end
            te += PART_PS;
          end
        end
      end
    join_none

    repeat (3000) @(posedge env.sys.clk_i);
    cuts = 0;
    while (cuts < num_cuts) begin
      int unsigned        now_budget = env.budget_of(env.pwr.level_acked);
      logic [LEVEL_W-1:0] level;
      int                 victim;
      time                t_window;
      time                t_r;

      repeat (tb_range(300, 900)) @(posedge env.sys.clk_i);
      if (now_budget < 400) begin
        level = NUM_LEVELS - 1;
        t_req.push_back($time);
        budget.push_back('1);
        exceed_end.push_back(0);
        env.pwr.request(level);
        continue;
      end

      // A running partition's next capture window, or its next address step
      victim = -1;
      for (int k = 0; k < 12; k++) begin
        int p = (k + int'(tb_range(0, 11))) % 12;
        if (ports.mons[p].in_session && (ports.mons[p].shifted || ports.mons[p].mem_active())) begin
          victim = p;
          break;
        end
      end
      if (victim >= 0 && ports.mons[victim].mem_active()) begin
        lhs_tgt_rate_mon m = ports.mons[victim];
        int unsigned     n = 0;
        do begin
          @(posedge m.vif.clk_i);
          n++;
        end while (!(m.msteps.burst_ops == 1 && m.last_mem_op == m.cycle) && n < 4000);
        t_window = $time;
        repeat (tb_range(0, 23)) @(posedge m.vif.clk_i);
        mem_cuts++;
      end else if (victim >= 0) begin
        virtual lhs_part_if vif = env.parts[victim].vif;
        int unsigned        n = 0;
        bit                 los = env.parts[victim].cur_sess != null && env.parts[victim].cur_sess.is_los();
        do begin
          @(posedge vif.clk_i);
          n++;
        end while (!(vif.scan_en === 1'b0 && vif.quiesce_req === 1'b1) && n < 4000);
        t_window = $time;

        // A LOS cut lands anywhere from the window to the next launch edge
        if (los && los_traffic) begin
          repeat (tb_range(0, 48)) @(posedge vif.clk_i);
          los_cuts++;
        end else begin
          repeat (tb_range(0, 8)) @(posedge vif.clk_i);
        end
      end else begin
        t_window = $time;
      end

      // A level below the cost the engines run at, where there is one
      level = 0;
      for (int k = 0; k < 8; k++) begin
        logic [LEVEL_W-1:0] l = LEVEL_W'(tb_range(0, NUM_LEVELS - 2));
        if (env.budget_of(l) < now_budget
            && env.budget_of(l) < ports.active_cost($time - 24 * PART_PS)) begin
          level = l;
          break;
        end
      end
      t_req.push_back($time + 2 * CENTRAL_PS);
      budget.push_back(env.budget_of(level));
      exceed_end.push_back(0);
      fork
        env.pwr.request(level);
      join_none
      @(posedge env.pwr.vif.req);
      t_r = $time;
      t_req[t_req.size() - 1] = t_r;
      if (victim >= 0) begin
        int unsigned off = int'((t_r - t_window) / PART_PS);
        offsets[(off > 16) ? 16 : off]++;
      end
      wait (env.pwr.in_request == 1'b0);
      cuts++;
    end
    repeat (2000) @(posedge env.sys.clk_i);
    stop_eval = 1'b1;
    t_req.push_back($time);
    budget.push_back('1);
    exceed_end.push_back(0);
    env.pwr.request(NUM_LEVELS - 1);
    stop_traffic = 1'b1;

    // Worst latency over every cut
    worst     = 0;
    worst_cut = 0;
    cuts      = 0;
    foreach (t_req[i]) begin
      time lat;
      if (budget[i] == '1) begin
        continue;
      end
      cuts++;
      lat = (exceed_end[i] > t_req[i]) ? exceed_end[i] - t_req[i] : 0;
      acting += (lat != 0);
      tb_info($sformatf("cut %0d to %0d tokens: active cost fits after %0.1f partition cycles",
                        i, budget[i], real'(lat) / real'(PART_PS)));
      if (lat > worst) begin
        worst     = lat;
        worst_cut = i;
      end
    end
    foreach (offsets[o]) begin
      if (offsets[o] != 0) begin
        tb_info($sformatf("cuts requested %0d partition cycles into a capture window: %0d", o, offsets[o]));
      end
    end
    tb_info($sformatf("target cut latency%s: worst %0.1f partition cycles over %0d cuts (cut %0d), %0d cuts found the cost above the new budget, limit 64",
                      mem_traffic ? " with memory sessions" : "", real'(worst) / real'(PART_PS), cuts, worst_cut,
                      acting));
    if (mem_traffic) begin
      tb_info($sformatf("cut latency: %0d cuts timed from an address step, %0d memory records checked", mem_cuts,
                        env.sb.mem_records_checked));
      tb_check(mem_cuts * 3 >= num_cuts, $sformatf("only %0d of %0d cuts were timed from an address step", mem_cuts,
                                                   num_cuts));
    end
    if (los_traffic) begin
      int unsigned launches = 0;
      int unsigned restarts = 0;
      foreach (ports.mons[p]) begin
        launches += ports.mons[p].launches;
        restarts += ports.mons[p].launch_restarts;
      end
      tb_info($sformatf("cut latency: %0d LOS sessions, %0d cuts timed from a LOS window, %0d launch edges, %0d launch periods restarted",
                        los_sessions, los_cuts, launches, restarts));
      tb_check(los_cuts * 3 >= num_cuts, $sformatf("only %0d of %0d cuts were timed from a LOS window", los_cuts,
                                                   num_cuts));
      tb_check(restarts > 0, "cut latency: no cut restarted a launch period");
    end
    tb_check(acting * 2 >= cuts, $sformatf("only %0d of %0d cuts found the cost above the new budget", acting, cuts));
    tb_check(cuts == num_cuts, $sformatf("only %0d of %0d cuts were judged", cuts, num_cuts));
    tb_check(worst <= 64 * PART_PS,
             $sformatf("target: active cost above the new budget %0.1f partition cycles after a cut",
                       real'(worst) / real'(PART_PS)));
    env.wait_records(2000000);
  endtask

  // ===========================================================================
  // Target: memory operation rate
  // ===========================================================================

  // One memory session per divider 4 to 16 on partitions 0 to 12, each of
  // two March C- memories. The first covers the soft start, so the second
  // (1,024 words at divider 4, 256 words otherwise) runs wholly at the
  // target. Its operations are counted at the port from its first to its
  // last. MBS-13: at divider 4 at least 0.95 per cycle. MBS-14: at divider
  // d every step of n operations is followed by ceil(n x d / 4) - n idle
  // cycles, so the rate is at most 4 / d.
  task run_mem_rate();
    lhs_session sess[DIV_MAX + 1];
    for (int p = 0; p < NUM_PART; p++) begin
      env.mbase[p] = 16;
    end
    start_tables();
    for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
      lhs_mem_desc m = new();
      m.set_count(2);
      m.entry[0].set(1, 10, 32, 1, 1, 1, 2);
      m.entry[1].set(2, (d == DIV_MIN) ? 10 : 8, 64, 2, 2, 2, 4);
      sess[d] = mem_session(d - DIV_MIN, m, d);
      env.parts[d - DIV_MIN].collar.record_ops = 1'b1;
      env.launch(sess[d]);
    end
    env.wait_records(3000000);
    for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
      check_mem_rate(d - DIV_MIN, d);
    end
  endtask

  function void check_mem_rate(int unsigned p, int unsigned d);
    lhs_mem_collar   c = env.parts[p].collar;
    longint unsigned first = 0;
    longint unsigned last = 0;
    longint unsigned ops = 0;
    int unsigned     n = 0;
    int unsigned     bad_gaps = 0;
    longint unsigned span;
    real             rate;
    foreach (c.op_q[i]) begin
      if (c.op_q[i].id != 2) begin
        continue;
      end
      if (ops == 0) begin
        first = c.op_q[i].cycle;
      end else if (c.op_q[i].cycle != last + 1) begin
        bad_gaps += (c.op_q[i].cycle - last - 1 != lhs_mem_run::owed_idle(n, d));
        n = 0;
      end
      n++;
      ops++;
      last = c.op_q[i].cycle;
    end
    span = last - first + 1;
    rate = (ops == 0) ? 0.0 : real'(ops) / real'(span);
    tb_check(ops == 10 * ((d == DIV_MIN) ? 1024 : 256),
             $sformatf("divider %0d: %0d operations of the measured memory at the port", d, ops));
    if (d == DIV_MIN) begin
      tb_info($sformatf("target memory operation rate: %0.4f operations per partition cycle over a 1,024-word March C- run at divider 4 (%0d operations in %0d cycles), at least 0.95",
                        rate, ops, span));
      tb_check(rate >= 0.95, $sformatf("MBS-13: %0.4f operations per cycle at divider 4", rate));
    end else begin
      span += lhs_mem_run::owed_idle(n, d);
      rate = real'(ops) / real'(span);
      tb_info($sformatf("memory operation rate at divider %0d: %0.4f per partition cycle (%0d operations in %0d cycles), limit 4/%0d = %0.4f",
                        d, rate, ops, span, d, 4.0 / d));
      tb_check(ops * d <= 4 * span, $sformatf("MBS-14: %0.4f operations per cycle at divider %0d", rate, d));
    end
    tb_check(bad_gaps == 0, $sformatf("section 11.8: %0d steps at divider %0d not followed by ceil(n x d / 4) - n idle cycles",
                                      bad_gaps, d));
  endfunction

  // ===========================================================================
  // Target: granted tokens average 85% of the budget
  // ===========================================================================

  // Twelve commands are kept waiting, on idle partitions, topped up between
  // bursts of 8 samples. Base costs are mixed and one partition's
  // command is large enough to age under the programmed wait bound.
  // HELD_TOTAL is read back to back, and every read is a sample.
  //
  // A command waits from its push until its descriptor is requested on AR,
  // which follows its admission. Every waiting command is eligible: its
  // partition has no other session, there are no conflict groups, and its
  // start cost fits RAMP_STEP and the budget.
  task run_utilization();
    int unsigned     window;
    int unsigned     warmup;
    real             sum;
    int unsigned     samples;
    int unsigned     short_samples;
    int unsigned     least_waiting;
    int unsigned     most_waiting;
    int unsigned     skip_samples;
    int unsigned     aged;
    longint unsigned start;
    longint unsigned wait_max;
    int unsigned     big_part;
    int unsigned     bases[8] = '{20, 45, 70, 100, 140, 180, 220, 250};
    bit              base_seen[int unsigned];
    lhs_session      queued[$];

    if (!$value$plusargs("WINDOW=%d", window)) begin
      window = 200000;
    end
    warmup   = 10000;
    big_part = 7;
    for (int p = 0; p < NUM_PART; p++) begin
      env.base[p] = bases[p % 8];
    end
    env.wait_bound       = 3000;
    env.sb.check_loads   = 1'b0;
    env.sb.strict_timing = 1'b0;
    env.reg_poll_enable  = 1'b0;
    env.program_all();
    env.pwr.request(NUM_LEVELS - 1);
    env.sys.part_clk_en = '1;
    foreach (env.cgroup[g]) begin
      tb_check(env.cgroup[g] == '0, "utilization: a conflict group is programmed");
    end

    sum           = 0.0;
    samples       = 0;
    short_samples = 0;
    least_waiting = '1;
    most_waiting  = 0;
    skip_samples  = 0;
    aged          = 0;
    wait_max      = 0;
    start         = env.cycle;
    while (env.cycle - start < warmup + window) begin
      int unsigned held;
      int unsigned order[NUM_PART];
      foreach (order[p]) begin
        order[p] = p;
      end
      order.shuffle();
      foreach (order[k]) begin
        int unsigned p = order[k];
        if (queued.size() < 12 && env.sb.pending[p].size() == 0) begin
          lhs_session s = make_session(p, toggle_mode_e'(tb_range(0, 3)), tb_range(12, 40),
                                       tb_range(6, 16), (p == big_part) ? 4 : tb_range(4, 8), 1'b0, 1'b0);
          if (name == "utilization_los" && tb_chance(50)) begin
            s.set_launch(LAUNCH_LOS);
            los_sessions++;
          end
          env.launch(s);
          queued.push_back(s);
        end
      end
      for (int i = 0; i < 8; i++) begin
        bit          in_window;
        int unsigned waiting;
        int unsigned headroom;
        env.read_held_total(held);
        in_window = env.cycle - start >= warmup;

        // Admitted commands leave the waiting list
        for (int k = queued.size() - 1; k >= 0; k--) begin
          if (env.axi.times_read(queued[k].desc_addr) != 0) begin
            longint unsigned w = env.cycle - queued[k].c_push;
            if (in_window && w > wait_max) begin
              wait_max = w;
            end
            if (in_window && w >= env.wait_bound + AGED_MARGIN) begin
              aged++;
            end
            if (in_window) begin
              base_seen[env.base[queued[k].part]] = 1'b1;
            end
            queued.delete(k);
          end
        end
        waiting = 0;
        foreach (queued[k]) begin
          int unsigned cost = start_cost(queued[k]);
          waiting += (env.sb.pending[queued[k].part].size() == 1 && cost <= env.ramp_step
                      && cost <= env.budget_of(env.pwr.level_acked));
        end
        if (!in_window) begin
          continue;
        end

        // DR10: the oldest waiting command does not fit and a younger one does
        headroom = (held < 1023) ? 1023 - held : 0;
        if (queued.size() > 1 && start_cost(queued[0]) > headroom) begin
          foreach (queued[k]) begin
            if (k > 0 && start_cost(queued[k]) <= headroom) begin
              skip_samples++;
              break;
            end
          end
        end

        sum += real'(held);
        samples++;
        short_samples += (waiting < 6);
        if (waiting < least_waiting) begin
          least_waiting = waiting;
        end
        if (waiting > most_waiting) begin
          most_waiting = waiting;
        end
      end
      env.drain_ring();
    end
    foreach (queued[k]) begin
      if (env.cycle - queued[k].c_push > wait_max) begin
        wait_max = env.cycle - queued[k].c_push;
      end
    end
    tb_info($sformatf("utilization window %0d central cycles after %0d of warm-up, %0d samples of HELD_TOTAL",
                      window, warmup, samples));
    tb_info($sformatf("utilization workload: %0d to %0d eligible commands waiting, %0d samples with fewer than six",
                      least_waiting, most_waiting, short_samples));
    if (name == "utilization_los") begin
      tb_info($sformatf("utilization workload: %0d LOS sessions pushed", los_sessions));
      tb_check(los_sessions > 0, "utilization: no LOS session was pushed");
    end
    tb_info($sformatf("utilization workload: %0d base costs admitted, %0d commands aged (longest wait %0d cycles, wait bound %0d plus %0d)",
                      base_seen.num(), aged, wait_max, env.wait_bound, AGED_MARGIN));
    tb_info($sformatf("utilization workload: %0d samples with the oldest waiting command not fitting and a younger one fitting",
                      skip_samples));
    tb_info($sformatf("target utilization: %0.4f of the 1,023-token budget over %0d central cycles (required 0.85)",
                      (samples > 0) ? sum / samples / 1023.0 : 0.0, window));
    tb_check(samples > 0 && short_samples == 0,
             $sformatf("fewer than six eligible commands waited in %0d of %0d samples", short_samples, samples));
    tb_check(aged > 0, "no command aged during the window");
    tb_check(base_seen.num() == 8, $sformatf("only %0d of the 8 base costs were admitted during the window",
                                             base_seen.num()));
    tb_check(skip_samples > 0, "the oldest waiting command never waited while a younger one fitted");
    tb_check(samples > 0 && sum / samples >= 0.85 * 1023.0,
             $sformatf("target: granted tokens average %0.4f of the budget, at least 0.85 required",
                       (samples > 0) ? sum / samples / 1023.0 : 0.0));
    env.wait_records(3000000);
  endtask

  // Start cost of a command (TOK-3), with the factor row of its launch kind
  function int unsigned start_cost(lhs_session s);
    return lhs_tgt_price(env.base[s.part], env.load_factor(s.launch, s.mode), DIV_MAX);
  endfunction

  // ===========================================================================
  // Finding 14: starts released together stay within the ramp
  // ===========================================================================

  // TOK-20: the ramp allowance is loaded with RAMP_STEP every 256 cycles
  // from cycle 0, so the ramp amounts granted within one fixed window never
  // exceed RAMP_STEP. At the ports a start grant shows as the first shift
  // period at divider 16 (its whole price, TOK-19, TOK-21) and a raise as a
  // period that costs more than the one before (the difference). The ports
  // see a grant after a link and period delay that the specification does
  // not fix, so the test looks for one alignment of fixed 256-cycle windows
  // that holds for the whole run and reports it. TOK-22: no raise comes
  // before a session's first shift, so every first period is at divider 16.
  task run_ramp_window();
    int unsigned     ramp;
    int unsigned     n;
    longint unsigned t0;
    longint unsigned c_step[$];
    int unsigned     v_step[$];
    int unsigned     worst[256];
    int unsigned     best;
    int              fits[$];
    int unsigned     raises;
    int unsigned     starts;

    // Every start costs more than half of RAMP_STEP, and sessions raise to
    // divider 4, so start grants and raises compete for the allowance
    ramp = 100;
    for (int p = 0; p < 10; p++) begin
      env.base[p] = 55 + p;
    end
    env.ramp_step  = ramp;
    env.wait_bound = 100000;
    env.sb.strict_timing = 1'b0;
    start_tables();
    for (int p = 0; p < 10; p++) begin
      ports.mons[p].keep_all = 1'b1;
      env.parts[p].qack_mode = QACK_NEVER;
    end
    for (int p = 0; p < 10; p++) begin
      env.launch(make_session(p, TOGGLE_PLAIN, 16, 6, 4, 1'b0, 1'b0));
    end
    t0 = env.cycle;
    do begin
      @(posedge env.sys.clk_i);
      n = 0;
      for (int p = 0; p < 10; p++) begin
        n += (env.parts[p].vif.quiesce_req === 1'b1);
      end
    end while (n < 10 && env.cycle - t0 < 50000);
    tb_check(n == 10, $sformatf("only %0d of 10 quiesce requests rose", n));
    repeat (tb_range(1000, 3000)) @(posedge env.sys.clk_i);
    for (int p = 0; p < 10; p++) begin
      env.parts[p].qack_mode      = QACK_NORMAL;
      env.parts[p].qack_countdown = 1 + 3 * p;
    end
    env.wait_records(3000000);

    // Ramp amounts at the ports, in central cycles counted from the first
    // central edge (the edge at time CENTRAL_PS / 2)
    raises = 0;
    starts = 0;
    for (int p = 0; p < 10; p++) begin
      lhs_tgt_rate_mon m = ports.mons[p];
      int unsigned     prev = 0;
      foreach (m.periods[i]) begin
        lhs_tgt_period pr = m.periods[i];
        longint unsigned c = longint'((pr.t_start - CENTRAL_PS / 2) / CENTRAL_PS);
        if (pr.first) begin
          tb_check(pr.div == DIV_MAX,
                   $sformatf("TOK-22, PAR-24: partition %0d first shifts at divider %0d", p, pr.div));
          c_step.push_back(c);
          v_step.push_back(pr.cost);
          starts++;
        end else if (pr.cost > prev) begin
          c_step.push_back(c);
          v_step.push_back(pr.cost - prev);
          raises++;
        end
        prev = pr.cost;
      end
    end
    tb_check(starts >= 10 && raises >= 10,
             $sformatf("ramp window: only %0d starts and %0d raises seen", starts, raises));

    // Largest sum in a fixed window for every alignment
    best = '1;
    for (int o = 0; o < 256; o++) begin
      int unsigned sums[longint unsigned];
      sums.delete();
      worst[o] = 0;
      foreach (c_step[i]) begin
        longint unsigned w = (c_step[i] + 256 - o) / 256;
        if (!sums.exists(w)) begin
          sums[w] = 0;
        end
        sums[w] += v_step[i];
        if (sums[w] > worst[o]) begin
          worst[o] = sums[w];
        end
      end
      if (worst[o] <= ramp) begin
        fits.push_back(o);
      end
      if (worst[o] < best) begin
        best = worst[o];
      end
    end
    tb_info($sformatf("ramp window: %0d starts, %0d raises, RAMP_STEP %0d, %0d of 256 alignments hold, best sum %0d",
                      starts, raises, ramp, fits.size(), best));
    // rst_ni rises after the eleventh central edge (power_on_reset), so
    // cycle 0 of TOK-20 starts at offset 11. A window at offset 11 + d holds
    // the grants made d cycles before the ports show them.
    for (int d = 0; d < 256; d++) begin
      if (worst[(11 + d) % 256] <= ramp) begin
        tb_info($sformatf("ramp window: the TOK-20 windows hold with the ports %0d cycles behind the grants, the least such delay",
                          d));
        break;
      end
    end
    tb_info($sformatf("ramp window: largest rise of the cost at the ports within %0.1f cycles %0d (the rolling check of lhs_env)",
                      to_central(lhs_env::RAMP_WINDOW_PS), env.ramp_worst));
    tb_check(fits.size() > 0,
             $sformatf("TOK-20: every alignment of 256-cycle windows has a sum above RAMP_STEP %0d, the best %0d",
                       ramp, best));
  endtask

  task run_ramp_release();
    int unsigned     ramp;
    int unsigned     n;
    longint unsigned t0;
    time             step_t[$];
    int unsigned     step_v[$];
    string           step_s[$];
    int unsigned     worst;
    time             worst_t;

    // Every start costs more than half of RAMP_STEP, so no two start grants
    // fit in one window
    ramp = 100;
    for (int p = 0; p < 10; p++) begin
      env.base[p] = 55 + p;
    end
    env.ramp_step  = ramp;
    env.wait_bound = 100000;
    env.sb.strict_timing = 1'b0;
    start_tables();
    for (int p = 0; p < 10; p++) begin
      ports.mons[p].keep_all   = 1'b1;
      env.parts[p].qack_mode   = QACK_NEVER;
    end
    for (int p = 0; p < 10; p++) begin
      env.launch(make_session(p, TOGGLE_PLAIN, 16, 6, 4, 1'b0, 1'b0));
    end

    // Every request stands, and the answers are held back
    t0 = env.cycle;
    do begin
      @(posedge env.sys.clk_i);
      n = 0;
      for (int p = 0; p < 10; p++) begin
        n += (env.parts[p].vif.quiesce_req === 1'b1);
      end
    end while (n < 10 && env.cycle - t0 < 50000);
    tb_check(n == 10, $sformatf("only %0d of 10 quiesce requests rose", n));
    repeat (15000) @(posedge env.sys.clk_i);
    for (int p = 0; p < 10; p++) begin
      env.parts[p].qack_mode      = QACK_NORMAL;
      env.parts[p].qack_countdown = 1;
    end
    env.wait_records(3000000);

    // Current steps at the ports: a first shift costs its whole price, and a
    // faster period costs the difference
    for (int p = 0; p < 10; p++) begin
      lhs_tgt_rate_mon m = ports.mons[p];
      int unsigned     prev = 0;
      foreach (m.periods[i]) begin
        lhs_tgt_period pr = m.periods[i];
        if (pr.first) begin
          tb_check(pr.div == DIV_MAX,
                   $sformatf("PAR-24, TOK-22: partition %0d first shifts at divider %0d", p, pr.div));
          step_t.push_back(pr.t_start);
          step_v.push_back(pr.cost);
          step_s.push_back($sformatf("partition %0d starts at divider %0d", p, pr.div));
        end else if (pr.cost > prev) begin
          step_t.push_back(pr.t_start);
          step_v.push_back(pr.cost - prev);
          step_s.push_back($sformatf("partition %0d from %0d to divider %0d", p, m.periods[i - 1].div, pr.div));
        end
        prev = pr.cost;
      end
    end
    worst = 0;
    foreach (step_t[i]) begin
      int unsigned total = 0;
      foreach (step_t[j]) begin
        if (step_t[j] >= step_t[i] && step_t[j] < step_t[i] + 256 * CENTRAL_PS) begin
          total += step_v[j];
        end
      end
      if (total > worst) begin
        worst   = total;
        worst_t = step_t[i];
      end
    end
    tb_info($sformatf("ramp: %0d current steps, largest sum in a 256-cycle window %0d at %0t, RAMP_STEP %0d",
                      step_t.size(), worst, worst_t, ramp));
    foreach (step_t[j]) begin
      if (step_t[j] >= worst_t && step_t[j] < worst_t + 256 * CENTRAL_PS) begin
        tb_info($sformatf("ramp: step of %0d at %0t, %s", step_v[j], step_t[j], step_s[j]));
      end
    end
    tb_check(step_t.size() >= 10, "ramp: fewer than ten starts were seen");

    // One start grant fits in a window, so the first and third of any three
    // starts are granted more than 256 cycles apart. At the ports 128 cycles
    // are allowed for the spread of the delay from grant to first shift.
    begin
      time starts[$];
      for (int p = 0; p < 10; p++) begin
        foreach (ports.mons[p].periods[i]) begin
          if (ports.mons[p].periods[i].first) begin
            starts.push_back(ports.mons[p].periods[i].t_start);
          end
        end
      end
      starts.sort();
      for (int i = 2; i < starts.size(); i++) begin
        tb_check(starts[i] - starts[i - 2] >= 128 * CENTRAL_PS,
                 $sformatf("TOK-20: three starts above RAMP_STEP / 2 within %0.0f cycles at the ports",
                           to_central(starts[i] - starts[i - 2])));
      end
    end
    tb_info($sformatf("ramp: largest rise of the cost at the ports within %0.1f cycles %0d (the rolling check of lhs_env)",
                      to_central(lhs_env::RAMP_WINDOW_PS), env.ramp_worst));
    tb_check(worst <= ramp,
             $sformatf("TOK-20: current steps of %0d tokens within 256 cycles, RAMP_STEP %0d", worst, ramp));
  endtask

  // ===========================================================================
  // Finding 16: flush priced at the plain factor until the first load
  // ===========================================================================

  task run_flush_price();
    lhs_session      s;
    lhs_tgt_rate_mon m;
    int unsigned     p;
    int unsigned     plain;
    int unsigned     own;
    int unsigned     plain_samples;
    int unsigned     own_samples;

    p = 5;
    env.base[p] = 48;
    start_tables();
    m = ports.mons[p];
    m.keep_all = 1'b1;
    s = make_session(p, TOGGLE_QUART, 150, 4, 16, 1'b1, 1'b0);
    plain = lhs_tgt_price(48, env.factor[TOGGLE_PLAIN], 16);
    own   = lhs_tgt_price(48, env.factor[TOGGLE_QUART], 16);
    env.launch(s);
    plain_samples = 0;
    own_samples   = 0;
    while (s.t_record == 0 && env.sb.outstanding() != 0) begin
      int unsigned held;
      time         t;
      env.read_held_total(held);
      t = read_time();
      if (m.in_session && m.shifted && m.t_first_capture == 0) begin
        plain_samples++;
        tb_check(held == plain,
                 $sformatf("TOK-2: HELD_TOTAL %0d during flush and first load, expected %0d", held, plain));
      end else if (m.in_session && m.t_first_capture != 0 && t > m.t_first_capture + 100 * CENTRAL_PS
                   && m.cost_at(t) != 0) begin
        own_samples++;
        tb_check(held == own,
                 $sformatf("TOK-2: HELD_TOTAL %0d after the first load, expected %0d", held, own));
      end
      if (env.cycle % 512 < 8) begin
        env.drain_ring();
      end
    end
    env.wait_records(1000000);
    tb_info($sformatf("flush pricing: %0d samples before the first capture at %0d, %0d after at %0d",
                      plain_samples, plain, own_samples, own));
    tb_check(plain_samples > 20 && own_samples > 5, "flush pricing: too few samples in one of the phases");
  endtask

  // ===========================================================================
  // Finding 17: seed stalls while raises are in flight
  // ===========================================================================

  task run_stall_raise();
    lhs_session      s;
    lhs_tgt_rate_mon m;
    int unsigned     p;
    time             sample_t[$];
    int unsigned     sample_v[$];
    int unsigned     pauses;
    int unsigned     compared;
    int unsigned     prev_div;
    time             prev_end;
    int unsigned     gap_steps;
    int unsigned     ramp;
    int unsigned     rise;
    time             t_low;
    time             t_high;

    p = 3;
    env.base[p] = 40;
    if ($value$plusargs("RAMP_STEP=%d", ramp)) begin
      env.ramp_step = ramp;
    end
    env.sb.strict_timing = 1'b0;
    start_tables();
    env.axi.lat_min      = 200;
    env.axi.lat_max      = 900;
    env.axi.ar_ready_pct = 20;
    env.axi.r_gap_pct    = 95;
    m = ports.mons[p];
    m.keep_all = 1'b1;
    s = make_session(p, TOGGLE_PLAIN, 2, 160, 4, 1'b0, 1'b1);
    env.launch(s);
    while (env.sb.outstanding() != 0 && !(s.ended && !m.in_session)) begin
      int unsigned held;
      env.read_held_total(held);
      sample_t.push_back(read_time());
      sample_v.push_back(held);
      if (sample_t.size() % 64 == 0) begin
        env.drain_ring();
      end
    end
    env.wait_records(2000000);

    // Held never below the price of the rate at the ports
    compared = 0;
    foreach (sample_t[i]) begin
      int unsigned d = m.div_at(sample_t[i]);
      foreach (m.periods[k]) begin
        if (m.periods[k].t_start <= sample_t[i] && sample_t[i] < m.periods[k].t_end && !m.periods[k].exact) begin
          d = 0;
        end
      end
      if (d != 0) begin
        compared++;
        tb_check(sample_v[i] >= lhs_tgt_price(40, env.factor[TOGGLE_PLAIN], d),
                 $sformatf("TOK-4: HELD_TOTAL %0d while the engine shifts at divider %0d (price %0d)",
                           sample_v[i], d, lhs_tgt_price(40, env.factor[TOGGLE_PLAIN], d)));
      end
    end

    // After a pause the engine returns at divider 16. Between back-to-back
    // periods the divider falls by one step at most (TOK-22). A gap (capture
    // window, stalled boundary) may hold several raises, each a rate point
    // (PAR-19, PAR-21), and the ramp is their only limit, checked below. A
    // gap longer than any capture window with its dead and idle cycles is
    // taken as a pause.
    pauses    = 0;
    gap_steps = 0;
    prev_div = DIV_MAX;
    prev_end = 0;
    foreach (m.periods[k]) begin
      lhs_tgt_period pr = m.periods[k];
      if (!pr.exact) begin
        continue;
      end

      // A stall of d + 2 cycles pauses the engine, and UP_STALL releases its
      // tokens, so HELD_TOTAL must fall below the price it ran at
      if (!pr.first && pr.idle > PAUSE_GAP) begin
        int unsigned in_gap  = 0;
        int unsigned lowered = 0;
        foreach (sample_t[i]) begin
          if (sample_t[i] >= prev_end && sample_t[i] < pr.t_start) begin
            in_gap++;
            lowered += (sample_v[i] < lhs_tgt_price(40, env.factor[TOGGLE_PLAIN], prev_div));
          end
        end
        if (in_gap >= 10) begin
          tb_check(lowered != 0,
                   $sformatf("PAR-22: no shift for %0d cycles after divider %0d, and HELD_TOTAL never fell in %0d samples",
                             pr.idle, prev_div, in_gap));
        end
      end
      if (!pr.first && pr.idle > PAUSE_GAP) begin
        string held_seen = "";
        foreach (sample_t[i]) begin
          if (sample_t[i] + 300 * CENTRAL_PS > pr.t_start && sample_t[i] < pr.t_start + 100 * CENTRAL_PS) begin
            held_seen = {held_seen, $sformatf(" %0d@%0d", sample_v[i],
                                              longint'(sample_t[i] / CENTRAL_PS) - longint'(pr.t_start / CENTRAL_PS))};
          end
        end
        tb_info($sformatf("stall: divider %0d before a gap of %0d cycles, %0d after, HELD_TOTAL at cycles from the return:%s",
                          prev_div, pr.idle, pr.div, held_seen));
        pauses++;
        tb_check(pr.div == DIV_MAX,
                 $sformatf("TOK-4, PAR-22: shifting returns at divider %0d after %0d idle cycles",
                           pr.div, pr.idle));
      end else if (!pr.first && pr.idle <= 0) begin
        tb_check(pr.div + 1 >= prev_div,
                 $sformatf("TOK-22: divider went from %0d to %0d in back-to-back periods", prev_div, pr.div));
      end else if (!pr.first && pr.div + 1 < prev_div) begin
        gap_steps++;
        tb_info($sformatf("stall: divider went from %0d to %0d across %0d idle cycles", prev_div, pr.div,
                          pr.idle));
      end
      prev_div = pr.div;
      prev_end = pr.t_end;
    end
    // TOK-20 at the ports: every raise, start and resume is a ramp amount,
    // so the cost of the dividers shifted at rises by at most RAMP_STEP in
    // any window of 256 cycles (lhs_env)
    rise = ports.worst_rise(lhs_env::RAMP_WINDOW_PS, PAUSE_GAP, t_low, t_high);
    tb_info($sformatf("stall: largest rise of the cost at the ports %0d within %0.1f cycles (%0.0f to %0.0f), RAMP_STEP %0d",
                      rise, to_central(lhs_env::RAMP_WINDOW_PS), to_central(t_low), to_central(t_high),
                      env.ramp_step));
    if (rise > env.ramp_step) begin
      foreach (m.periods[k]) begin
        if (m.periods[k].t_start + 100 * CENTRAL_PS >= t_low && m.periods[k].t_start <= t_high) begin
          tb_info($sformatf("stall: period at %0.1f, divider %0d, cost %0d, %0d idle cycles before",
                            to_central(m.periods[k].t_start), m.periods[k].div, m.periods[k].cost,
                            m.periods[k].idle));
        end
      end
    end
    tb_check(rise <= env.ramp_step,
             $sformatf("TOK-20: cost at the ports rose by %0d within %0.1f cycles, RAMP_STEP %0d", rise,
                       to_central(lhs_env::RAMP_WINDOW_PS), env.ramp_step));
    tb_info($sformatf("stall: %0d periods, %0d returns after a stall, %0d changes of more than one step across a gap, %0d register samples against the ports",
                      m.periods.size(), pauses, gap_steps, compared));
    tb_check(pauses > 0, "stall: the engine never paused for seeds");
    tb_check(compared > 50, "stall: too few register samples while shifting");
  endtask

  // ===========================================================================
  // Finding 18: a paused session resumes while small commands keep coming
  // ===========================================================================

  task run_resume_bound();
    lhs_session      a;
    lhs_session      b;
    lhs_session      c;
    lhs_tgt_rate_mon mc;
    time             t_cut;
    time             t_resume;
    time             t_bound;
    int unsigned     small_count;
    bit              resumed;

    for (int l = 0; l < NUM_LEVELS; l++) begin
      env.level_budget[l] = 150;
    end
    env.level_budget[0] = 100;
    env.ramp_step       = 60;
    env.wait_bound      = 2000;
    env.base[0]         = 45;
    env.base[1]         = 45;
    env.base[2]         = 60;
    for (int p = 4; p < 16; p++) begin
      env.base[p] = 10;
    end
    env.sb.strict_timing = 1'b0;
    start_tables();
    mc = ports.mons[2];
    mc.keep_all = 1'b1;
    a = make_session(0, TOGGLE_PLAIN, 64, 12, 16, 1'b0, 1'b0);
    b = make_session(1, TOGGLE_PLAIN, 64, 12, 16, 1'b0, 1'b0);
    c = make_session(2, TOGGLE_PLAIN, 48, 10, 16, 1'b0, 1'b0);
    env.launch(a);
    env.launch(b);
    env.launch(c);
    wait (ports.mons[0].shifted && ports.mons[1].shifted && mc.shifted);
    repeat (200) @(posedge env.sys.clk_i);

    // Cut to 100: the newest session (c) is paused
    t_cut = $time;
    fork
      env.pwr.request(0);
    join_none
    small_count = 0;
    resumed     = 1'b0;
    while (!resumed && $time - t_cut < 200000 * CENTRAL_PS) begin
      int queued = 0;
      for (int p = 4; p < 16; p++) begin
        queued += env.parts[p].sess_q.size();
      end
      if (queued < 2) begin
        for (int p = 4; p < 16; p++) begin
          if (env.sb.pending[p].size() == 0) begin
            env.launch(make_session(p, TOGGLE_PLAIN, 8, 4, 16, 1'b0, 1'b0));
            small_count++;
            break;
          end
        end
      end
      repeat (50) @(posedge env.sys.clk_i);
      env.drain_ring();
      foreach (mc.periods[k]) begin
        if (mc.periods[k].t_start > t_cut && mc.periods[k].idle > PAUSE_GAP) begin
          resumed  = 1'b1;
          t_resume = mc.periods[k].t_start;
          break;
        end
      end
    end
    env.wait_records(2000000);

    // The bound: the later of the wait bound after the cut and the end of
    // the two sessions whose tokens it needs, then 3,000 cycles for the
    // small sessions already admitted to end
    t_bound = t_cut + env.wait_bound * CENTRAL_PS;
    foreach (ports.mons[q]) begin
      if (q < 2 && ports.mons[q].t_end_log.size() != 0 && ports.mons[q].t_end_log[0] > t_bound) begin
        t_bound = ports.mons[q].t_end_log[0];
      end
    end
    t_bound += 3000 * CENTRAL_PS;
    tb_info($sformatf("resume: %0d small commands, resumed %0.0f cycles after the cut, bound %0.0f",
                      small_count, resumed ? to_central(t_resume - t_cut) : -1.0, to_central(t_bound - t_cut)));
    tb_check(resumed, "TOK-16: the paused session never resumed");
    tb_check(!resumed || t_resume <= t_bound,
             $sformatf("TOK-16: the paused session resumed %0.0f cycles after the cut, bound %0.0f",
                       to_central(t_resume - t_cut), to_central(t_bound - t_cut)));
    tb_check(small_count > 3, "resume: too few small commands arrived");
  endtask

  // ===========================================================================
  // Finding 19: an aged command between two periodic partitions
  // ===========================================================================

  task run_aged_cgroup();
    lhs_session      a;
    lhs_session      tmpl[2];
    int unsigned     parts[2] = '{1, 2};
    int unsigned     period;
    time             t_push;
    time             t_admit;
    time             t_bound;
    time             longest;
    bit              admitted;

    period = 700;
    env.cgroup[0]  = 24'h00_0003;
    env.cgroup[1]  = 24'h00_0005;
    env.wait_bound = 3000;
    start_tables();

    // Partitions 1 and 2 run from their timers
    foreach (parts[i]) begin
      int unsigned p = parts[i];
      tmpl[i] = make_session(p, TOGGLE_PLAIN, 24, 6, 16, 1'b0, 1'b0);
      env.prepare(tmpl[i]);
      tmpl[i].reused = 1'b1;
      env.parts[p].template  = tmpl[i];
      env.sys.part_clk_en[p] = 1'b1;
      env.apb.wr(lhs_env::R_TEMPLATE_CMD + 12'(p * 4), {11'h0, tmpl[i].target_div, 6'h0, tmpl[i].mode, 8'h0});
      env.apb.wr(lhs_env::R_TEMPLATE_ADDR + 12'(p * 4), tmpl[i].desc_addr);
      env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period + 150 * i));
    end
    wait (ports.mons[1].sessions > 0 && ports.mons[2].sessions > 0);

    a = make_session(0, TOGGLE_PLAIN, 16, 4, 16, 1'b0, 1'b0);
    env.launch(a);
    t_push   = $time;
    admitted = 1'b0;
    while (!admitted && $time - t_push < 300000 * CENTRAL_PS) begin
      repeat (20) @(posedge env.sys.clk_i);
      if (ports.mons[0].sessions > 0) begin
        admitted = 1'b1;
        t_admit  = ports.mons[0].t_req;
      end
      env.drain_ring();
    end
    foreach (parts[i]) begin
      env.apb.wr(lhs_env::R_PERIOD + 12'(parts[i] * 4), 32'h0);
    end

    // The bound: the wait bound, then two sessions of the longest periodic
    // run (one admitted before the command aged), then 3,000 cycles
    longest = 0;
    foreach (parts[i]) begin
      lhs_tgt_rate_mon m = ports.mons[parts[i]];
      foreach (m.t_end_log[k]) begin
        if (m.t_end_log[k] - m.t_start_log[k] > longest) begin
          longest = m.t_end_log[k] - m.t_start_log[k];
        end
      end
    end
    t_bound = t_push + (env.wait_bound + 3000) * CENTRAL_PS + 2 * longest;

    repeat (20000) @(posedge env.sys.clk_i);
    env.drain_ring();
    foreach (parts[i]) begin
      while (env.parts[parts[i]].template_runs.size() != 0 || env.parts[parts[i]].running) begin
        repeat (2000) @(posedge env.sys.clk_i);
        env.drain_ring();
      end
      env.parts[parts[i]].template = null;
    end
    env.wait_records(1000000);
    tb_info($sformatf("aged: admitted %0.0f cycles after the push (wait bound %0d), bound %0.0f, periodic runs %0d and %0d",
                      admitted ? to_central(t_admit - t_push) : -1.0, env.wait_bound, to_central(t_bound - t_push),
                      ports.mons[1].sessions, ports.mons[2].sessions));
    tb_check(admitted, "TOK-13: the aged command was never admitted");
    tb_check(!admitted || t_admit <= t_bound,
             $sformatf("TOK-13: admitted %0.0f cycles after the push, bound %0.0f",
                       to_central(t_admit - t_push), to_central(t_bound - t_push)));
    tb_check(ports.mons[1].sessions > 2 && ports.mons[2].sessions > 2,
             "aged: the periodic partitions ran too few sessions");
  endtask

endclass

// =============================================================================
// lhs_tb_tests_los.svh
// Launch-off-shift sessions at the top level
// =============================================================================

// =============================================================================
// Launch edges and LOS windows at the partition ports
// =============================================================================

// One launch edge, with its launch period and the window after it. Cycles
// are those of the watch, counted at falling edges of the partition clock.
class lhs_los_launch;
  longint unsigned load_start;
  longint unsigned period_start;
  longint unsigned edge_at;
  time             edge_t;
  int unsigned     period_len;
  int unsigned     load_len;
  int              full_at;
  int              half_at;
  int              tail;
  lhs_session      s;
endclass

// Samples the ports of one partition in the middle of every cycle, where
// both simulators see settled values, and checks the LOS rules that the
// test can see without the model: the 16 shift enables high together only
// at a launch edge of a LOS session, each capture pulse one (full) or two
// (half) cycles after its launch edge with scan enable low in between, and
// exactly the pulses of ORDER in every window.
class lhs_los_watch;

  virtual lhs_part_if vif;
  lhs_part_model      pm;
  int unsigned        part;

  longint unsigned    cycle;
  time                period_ps = 0;
  time                last_t;
  bit                 prev_scan;
  longint unsigned    load_start;
  longint unsigned    last_stagger;
  longint unsigned    last_pulse;
  lhs_los_launch      cur;
  lhs_los_launch      launches[$];
  int unsigned        launches_of[int unsigned];
  int unsigned        errors;
  int unsigned        pulses_checked;

  function new(lhs_part_model pm);
    this.pm   = pm;
    this.vif  = pm.vif;
    this.part = pm.part;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk_i);
      if (last_t != 0 && ($time - last_t < period_ps || period_ps == 0)) begin
        period_ps = $time - last_t;
      end
      last_t = $time;
      cycle++;
      sample();
    end
  endtask

  function void flag(string msg);
    errors++;
    tb_error($sformatf("LOS ports of partition %0d, cycle %0d: %s", part, cycle, msg));
  endfunction

  function bit los_now();
    return pm.cur_sess != null && pm.cur_sess.is_los();
  endfunction

  function void sample();
    bit scan  = vif.scan_en === 1'b1;
    bit full  = vif.capture_full === 1'b1;
    bit half  = vif.capture_half === 1'b1;
    bit all16 = scan && vif.shift_en === '1;
    bit some  = scan && (|vif.shift_en) === 1'b1;

    // Load start, and the end of the window before it
    if (scan && !prev_scan) begin
      load_start = cycle;
      if (cur != null) close_window();
    end
    if (!scan && vif.quiesce_req !== 1'b1 && cur != null) begin
      close_window();
    end

    // Staggered shifts and launch edges
    if (some && !all16) begin
      last_stagger = cycle;
    end
    if (all16) begin
      if (!los_now()) begin
        flag("all 16 shift enables high together outside a LOS session (PAR-32)");
      end
      if (cur != null) begin
        close_window();
      end
      cur              = new();
      cur.s            = pm.cur_sess;
      cur.load_start   = load_start;
      cur.period_start = (last_stagger >= load_start && last_stagger != 0) ? last_stagger + 1 : load_start;
      cur.edge_at      = cycle;
      cur.edge_t       = $time;
      cur.period_len   = int'(cycle - cur.period_start) + 1;
      cur.load_len     = int'(cycle - load_start) + 1;
      cur.full_at      = -1;
      cur.half_at      = -1;
      cur.tail         = -1;
      launches.push_back(cur);
      if (cur.s != null) begin
        if (launches_of.exists(cur.s.id)) begin
          launches_of[cur.s.id]++;
        end else begin
          launches_of[cur.s.id] = 1;
        end
      end
    end

    // Pulses of the window
    if ((full || half) && los_now()) begin
      int gap;
      if (cur == null) begin
        flag("capture pulse in a LOS session before any launch edge (PAR-33)");
        return;
      end
      gap = int'(cycle - cur.edge_at);
      pulses_checked++;
      if (full) begin
        if (gap != 1 || cur.full_at >= 0) begin
          flag($sformatf("capture_full %0d cycles after the launch edge, a second one %0d (PAR-33)", gap,
                         cur.full_at >= 0));
        end
        cur.full_at = gap;
      end
      if (half) begin
        if (gap != 2 || cur.half_at >= 0) begin
          flag($sformatf("capture_half %0d cycles after the launch edge, a second one %0d (PAR-33)", gap,
                         cur.half_at >= 0));
        end
        cur.half_at = gap;
      end
      if (scan) begin
        flag("scan enable high with a capture pulse (PAR-33)");
      end
      last_pulse = cycle;
    end
    if (scan && cur != null && cur.s == pm.cur_sess && los_now() && cycle > cur.edge_at
        && cycle - cur.edge_at <= 2) begin
      flag("scan enable high in the first two cycles after a launch edge (PAR-33)");
    end
    prev_scan = scan;
  endfunction

  // A window ends at the next load start, the next launch or the end of the
  // session. Its pulses must be exactly those of ORDER.
  function void close_window();
    lhs_los_launch l = cur;
    cur = null;
    if (l.s == null || l.s.is_memory()) begin
      return;
    end
    if (l.full_at >= 0 || l.half_at >= 0) begin
      l.tail = int'(cycle - l.edge_at) - ((l.half_at >= 0) ? 2 : 1);
    end
    if (vif.scan_en === 1'b1 && vif.shift_en === '1) begin
      flag("launch edge with no window after the previous one (PAR-33)");
      return;
    end
    case (l.s.order)
      CAPTURE_FULL:      if (l.full_at != 1 || l.half_at >= 0) flag_order(l);
      CAPTURE_HALF:      if (l.half_at != 2 || l.full_at >= 0) flag_order(l);
      CAPTURE_FULL_HALF: if (l.full_at != 1 || l.half_at != 2) flag_order(l);
      default:           flag("a LOS session with ORDER HALF_FULL reached the partition (PAR-36)");
    endcase
  endfunction

  function void flag_order(lhs_los_launch l);
    // A window cut by an abort or a reset may miss its pulses
    if (l.s.abort_ok || l.s.reset_ok || !(l.s.exp_status inside {STATUS_PASS, STATUS_FAIL})) begin
      return;
    end
    flag($sformatf("window of ORDER %s with full at %0d and half at %0d (PAR-33)", l.s.order.name(),
                   l.full_at, l.half_at));
  endfunction

  function int unsigned count_of(lhs_session s);
    return launches_of.exists(s.id) ? launches_of[s.id] : 0;
  endfunction

  // Longest time from the last capture pulse to the next load of a session
  function int unsigned longest_tail(lhs_session s);
    int unsigned m = 0;
    foreach (launches[i]) begin
      if (launches[i].s == s && launches[i].tail > int'(m)) begin
        m = launches[i].tail;
      end
    end
    return m;
  endfunction

endclass

// =============================================================================
// Tests
// =============================================================================

class lhs_test_los extends lhs_test_mem;

  lhs_los_watch watch[NUM_PART];

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  // ===========================================================================
  // Set-up
  // ===========================================================================

  // LOS factors above the LOC ones, so every price shows the launch kind
  function void los_tables();
    set_factor(LAUNCH_LOC, TOGGLE_PLAIN, 8);
    set_factor(LAUNCH_LOC, TOGGLE_HALF, 5);
    set_factor(LAUNCH_LOC, TOGGLE_QUART, 3);
    set_factor(LAUNCH_LOC, TOGGLE_EIGHT, 2);
    set_factor(LAUNCH_LOS, TOGGLE_PLAIN, 11);
    set_factor(LAUNCH_LOS, TOGGLE_HALF, 7);
    set_factor(LAUNCH_LOS, TOGGLE_QUART, 4);
    set_factor(LAUNCH_LOS, TOGGLE_EIGHT, 3);
  endfunction

  function void set_factor(launch_e l, toggle_mode_e m, int unsigned v);
    if (l == LAUNCH_LOS) begin
      env.los_factor[m] = v;
    end else begin
      env.factor[m] = v;
    end
  endfunction

  function int unsigned factor_of(launch_e l, toggle_mode_e m);
    return env.factor_of(l, m);
  endfunction

  task start_watch();
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int q = p;
      watch[q] = new(env.parts[q]);
      fork
        watch[q].run();
      join_none
    end
  endtask

  function lhs_session los_session(int unsigned part, int unsigned len, int unsigned patterns, int unsigned div,
                                   capture_order_e order, int unsigned dead_before = 2,
                                   int unsigned dead_after = 1);
    lhs_session s = plain_session(part, len, (patterns > 64) ? 64 : patterns, div, order);
    s.set_launch(LAUNCH_LOS);
    s.order       = order;
    if (patterns > 64) begin
      s.pattern_count = PATTERN_W'(patterns);
      s.size_arrays();
    end
    s.dead_before = 3'(dead_before);
    s.dead_after  = 3'(dead_after);
    return s;
  endfunction

  // Launch edges at the ports of every LOS session that passed
  function void check_launch_counts(lhs_session list[$]);
    foreach (list[i]) begin
      lhs_session s = list[i];
      if (!s.is_los() || !(s.seen_status inside {STATUS_PASS, STATUS_FAIL})) begin
        continue;
      end
      tb_check(watch[s.part].count_of(s) == s.pattern_count,
               $sformatf("PAR-32: session %0d showed %0d launch edges for %0d patterns", s.id,
                         watch[s.part].count_of(s), s.pattern_count));
    end
  endfunction

  function int unsigned watch_errors();
    int unsigned n = 0;
    foreach (watch[p]) begin
      n += watch[p].errors;
    end
    return n;
  endfunction

  // ===========================================================================
  // Top
  // ===========================================================================

  virtual task run();
    los_tables();
    start_watch();
    case (name)
      "los_shapes":      run_shapes();
      "los_long":        run_long();
      "los_features":    run_features();
      "los_reseed_one":  run_reseed_one();
      "los_aim":         run_aim();
      "los_cut_below":   run_cut_below();
      "los_quiesce":     run_quiesce_los();
      "los_half_full":   run_half_full();
      "los_periodic":    run_periodic_los();
      "los_merge":       run_merge();
      "los_mem_template": run_mem_template();
      "los_mixed":       run_mixed();
      "los_stall":       run_stall();
      default:           tb_error($sformatf("no LOS test %s", name));
    endcase
  endtask

  // ===========================================================================
  // Shapes
  // ===========================================================================

  // Chain lengths 1 and 2 at dividers 4, 9 and 16 in every allowed ORDER,
  // with dead cycles from 0 to 7, one session per partition at a time
  task run_shapes();
    int unsigned lens[2]    = '{1, 2};
    int unsigned divs[3]    = '{4, 9, 16};
    int unsigned befores[6] = '{0, 7, 3, 1, 5, 2};
    int unsigned afters[6]  = '{7, 0, 1, 4, 2, 6};
    lhs_session  all[$];
    int unsigned k = 0;
    setup();
    foreach (lens[i]) begin
      foreach (divs[j]) begin
        for (int o = 0; o < 3; o++) begin
          lhs_session s = los_session(k % NUM_PART, lens[i], tb_range(3, 12), divs[j], capture_order_e'(o),
                                      befores[k % 6], afters[(k / 2) % 6]);
          s.window_exp = WINDOW_EXP_W'(tb_range(0, 2));
          env.launch(s);
          all.push_back(s);
          k++;
        end
      end
    end
    env.wait_records(3000000);
    check_launch_counts(all);
  endtask

  // Chains of 1,024 cells at divider 4 and 16, and one at divider 11 with
  // an all-masked first pattern
  task run_long();
    lhs_session all[$];
    setup();
    all.push_back(los_session(2, MAX_CHAIN_LEN, 2, 4, CAPTURE_FULL_HALF, 7, 7));
    all.push_back(los_session(7, MAX_CHAIN_LEN, 1, 16, CAPTURE_HALF, 0, 0));
    all.push_back(los_session(13, MAX_CHAIN_LEN, 2, 11, CAPTURE_FULL, 4, 3));
    all[2].mask_mode  = MASK_MEMORY;
    all[2].mask_count = 7'd2;
    all[2].size_arrays();
    all[2].masks[0] = '1;
    foreach (all[i]) begin
      env.launch(all[i]);
    end
    env.wait_records(3000000);
    check_launch_counts(all);
  endtask

  // ===========================================================================
  // Datapath features under LOS
  // ===========================================================================

  // Per-pattern reseeding with and without PRPG masks, memory masks over X
  // sources, all-masked patterns from each mask source and the three
  // low-toggle weights, whose toggle rate must stay within the weight
  task run_features();
    lhs_session  all[$];
    lhs_session  s;
    int unsigned want_masked[$];
    real         limit[NUM_MODES] = '{1.0, 0.5, 0.25, 0.125};
    setup();
    env.axi.lat_min = 20;
    env.axi.lat_max = 80;

    // Reseeding, short chains
    for (int i = 0; i < 4; i++) begin
      s = los_session(i, tb_range(1, 6), tb_range(10, 24), (i % 2) ? 4 : tb_range(5, 16),
                      capture_order_e'(i % 3), tb_range(0, 7), tb_range(0, 7));
      s.reseed    = 1'b1;
      s.mask_mode = (i >= 2) ? MASK_PRPG : MASK_NONE;
      s.size_arrays();
      all.push_back(s);
    end

    // Memory masks with X sources
    for (int i = 0; i < 2; i++) begin
      s = los_session(4 + i, tb_range(2, 16), tb_range(6, 16), tb_range(4, 16), capture_order_e'(2 - i),
                      tb_range(0, 7), tb_range(0, 7));
      s.mask_mode  = MASK_MEMORY;
      s.mask_count = 7'(tb_range(1, 9));
      s.x_enable   = 1'b1;
      s.size_arrays();
      all.push_back(s);
    end

    // All-masked patterns: memory, PRPG with an all-ones seed, reseeded masks
    s = los_session(6, tb_range(3, 20), 10, 4, CAPTURE_FULL_HALF);
    s.mask_mode  = MASK_MEMORY;
    s.mask_count = 7'd4;
    s.x_enable   = 1'b1;
    s.size_arrays();
    s.masks[1] = '1;
    s.masks[3] = '1;
    all.push_back(s);
    want_masked.push_back(5);

    s = los_session(8, tb_range(3, 20), 6, tb_range(4, 16), CAPTURE_HALF);
    s.mask_mode = MASK_PRPG;
    s.mask_seed = '1;
    s.size_arrays();
    all.push_back(s);
    want_masked.push_back(1);

    s = los_session(9, tb_range(3, 20), 6, tb_range(4, 16), CAPTURE_FULL);
    s.mask_mode = MASK_PRPG;
    s.reseed    = 1'b1;
    s.size_arrays();
    s.seeds[2 * 2 + 1] = '1;
    s.seeds[2 * 4 + 1] = '1;
    all.push_back(s);
    want_masked.push_back(2);

    // Loads of one and two cells, where the whole unload of a pattern leaves
    // at the next launch edge: reseeding alone, PRPG masks alone and both
    for (int i = 0; i < 6; i++) begin
      s = los_session(16 + i, 1 + i % 2, 12, (i < 2) ? 4 : 16, CAPTURE_FULL_HALF, 2 * (i % 4), 1);
      s.reseed    = (i / 2) != 1;
      s.mask_mode = ((i / 2) != 0) ? MASK_PRPG : MASK_NONE;
      s.size_arrays();
      all.push_back(s);
    end

    foreach (all[i]) begin
      if (i >= 9) begin
        env.launch(all[i]);
        continue;
      end
      env.prepare(all[i]);
      if (i >= 6) begin
        tb_check(all[i].exp_masked_unloads == want_masked[i - 6],
                 $sformatf("test set-up: session %0d has %0d all-masked unloads, %0d intended", all[i].id,
                           all[i].exp_masked_unloads, want_masked[i - 6]));
      end
      env.launch_prepared(all[i]);
    end
    env.wait_records(3000000);

    // Low-toggle weights, one after another so each rate is its own
    for (int m = 1; m < NUM_MODES; m++) begin
      real rate;
      s = los_session(12 + m, 48, 8, tb_range(4, 16), capture_order_e'(m - 1), m, 7 - m);
      s.mode = toggle_mode_e'(m);
      env.parts[12 + m].toggle_bits  = 0;
      env.parts[12 + m].toggle_total = 0;
      env.launch(s);
      all.push_back(s);
      env.wait_records(3000000);
      rate = real'(env.parts[12 + m].toggle_bits) / real'(env.parts[12 + m].toggle_total);
      tb_info($sformatf("LOS mode %0d: chain-input toggle rate %0.4f", m, rate));
      tb_check(rate <= limit[m], $sformatf("low-toggle: rate %0.4f in LOS mode %0d above %0.3f", rate, m, limit[m]));
    end
    check_launch_counts(all);
  endtask

  // ===========================================================================
  // One-cell loads with reseeding, PRPG masks and paused launch periods
  // ===========================================================================

  // Partition 2 runs loads of one cell, each a launch period alone of 23
  // cycles at divider 16, with a seed pair per pattern. It runs alone, then
  // beside the reseeding and mask sessions of los_features. Level 0 holds no
  // session, so every cut to it pauses partition 2, and the cuts follow its
  // scan enable rise so that many land inside a launch period.
  task run_reseed_one();
    lhs_session  all[$];
    lhs_session  s;
    int unsigned paused_periods = 0;
    env.level_budget[0] = 1;
    setup();
    env.axi.lat_min = 20;
    env.axi.lat_max = 80;

    for (int beside = 0; beside < 2; beside++) begin
      all.delete();
      if (beside != 0) begin
        foreach (reseed_parts[i]) begin
          s = los_session(reseed_parts[i], tb_range(1, 6), tb_range(10, 24), tb_range(4, 16),
                          capture_order_e'(i % 3), tb_range(0, 7), tb_range(0, 7));
          s.reseed    = 1'b1;
          s.mask_mode = (i == 2) ? MASK_PRPG : MASK_NONE;
          s.size_arrays();
          all.push_back(s);
        end
        for (int i = 0; i < 2; i++) begin
          s = los_session(4 + i, tb_range(2, 16), tb_range(6, 16), tb_range(4, 16), capture_order_e'(2 - i),
                          tb_range(0, 7), tb_range(0, 7));
          s.mask_mode  = MASK_MEMORY;
          s.mask_count = 7'(tb_range(1, 9));
          s.x_enable   = 1'b1;
          s.size_arrays();
          all.push_back(s);
        end
      end
      s = los_session(2, 1, 24, 16, CAPTURE_FULL_HALF, 7, 7);
      s.reseed     = 1'b1;
      s.mask_mode  = MASK_PRPG;
      s.window_exp = WINDOW_EXP_W'(6);
      s.size_arrays();
      all.push_back(s);
      foreach (all[i]) begin
        env.launch(all[i]);
      end
      fork
        pause_launch_periods(s);
        env.wait_records(3000000);
      join
      check_launch_counts(all);
      tb_check(s.seen_status == STATUS_PASS,
               $sformatf("session %0d on partition 2 ended with status %0d", s.id, s.seen_status));
    end

    foreach (watch[2].launches[i]) begin
      paused_periods += (watch[2].launches[i].period_len > DIV_MAX + 7);
    end
    tb_info($sformatf("reseed_one: %0d of %0d launch periods of partition 2 held by a pause", paused_periods,
                      watch[2].launches.size()));
    tb_check(paused_periods > 0, "PAR-34: no pause was taken in a launch period of partition 2");
  endtask

  localparam int unsigned RESEED_NEIGHBOURS = 3;
  int unsigned reseed_parts[RESEED_NEIGHBOURS] = '{0, 1, 3};

  // Cuts to level 0 a few cycles after scan enable rises on partition 2, each
  // held briefly and then returned, until the session has its record
  task pause_launch_periods(lhs_session s);
    lhs_los_watch w = watch[2];
    while (s.t_record == 0) begin
      while (w.vif.scan_en !== 1'b1 && s.t_record == 0) begin
        @(negedge w.vif.clk_i);
      end
      if (s.t_record != 0) begin
        break;
      end
      repeat (tb_range(0, 40)) @(negedge w.vif.clk_i);
      env.pwr.request(0);
      repeat (tb_range(0, 60)) @(negedge w.vif.clk_i);
      env.pwr.request(NUM_LEVELS - 1);
      repeat (tb_range(0, 200)) @(negedge w.vif.clk_i);
    end
    env.pwr.request(NUM_LEVELS - 1);
  endtask

  // ===========================================================================
  // Pauses and throttles aimed at every cycle of a launch period and window
  // ===========================================================================

  // One LOS session at a time on partition AIM_PART, at its target divider
  // with no stall, so the launch period of the load after a load start lies
  // at a known cycle. A throttle to divider 16 taken in a launch period
  // restarts it, so the period's length gives the cycle where the rate was
  // taken (PAR-34): those landings calibrate the lead from the request edge
  // to the engine. Every cycle from the launch period's first to the end of
  // the window is then aimed at, with a throttle and with a pause. Level 1
  // fits the session at divider 16 but not at 15, so no raise follows a
  // throttle until the budget returns.
  //
  // The request edge is a central falling edge after a power-clock rise, so
  // it can be placed only every power-clock period (more than four partition
  // cycles). Waiting a number of partition cycles before the request leaves
  // some cycles of the launch period out for a whole run. Each cut is
  // therefore sent from the power-clock rise whose request edge gives the
  // target cycle, and a load whose grid misses it is let go. The partition
  // clock runs slightly off the central ones, so the grid moves against the
  // launch period from load to load.
  localparam int unsigned AIM_PART  = 6;
  localparam int unsigned AIM_LEN   = 16;
  localparam int unsigned AIM_LOADS = 24;

  int unsigned   aim_div;
  int unsigned   aim_before;
  int unsigned   aim_after;
  lhs_session    aim_sess;
  lhs_session    aim_done[$];
  int            latency;
  time           lead_samples[$];
  time           pwr_period;
  time           central_period;
  time           central_fall;
  int unsigned   lp_hits[int];
  int unsigned   aimed_hits[string];
  int unsigned   pause_in_period;
  int unsigned   pause_in_tail;
  int unsigned   pause_early;
  int unsigned   throttle_late;

  function int unsigned aim_cost(int unsigned d);
    return lhs_ref_model::cost(env.base[AIM_PART], factor_of(LAUNCH_LOS, TOGGLE_PLAIN), d);
  endfunction

  task run_aim();
    capture_order_e order;
    int unsigned    window_len;
    int unsigned    targets;
    int unsigned    o;
    if (!$value$plusargs("DIV=%d", aim_div)) begin
      aim_div = 4;
    end
    if (!$value$plusargs("ORDER=%d", o)) begin
      o = 2;
    end
    order      = capture_order_e'(o);
    aim_before = (aim_div == 4) ? 3 : 0;
    aim_after  = (aim_div == 4) ? 2 : 5;
    env.base[AIM_PART]  = 48;
    env.level_budget[0] = aim_cost(DIV_MAX) / 2;
    env.level_budget[1] = aim_cost(DIV_MAX) + (aim_cost(DIV_MAX - 1) - aim_cost(DIV_MAX)) / 2;
    setup();
    env.sb.strict_timing = 1'b0;
    tb_check(aim_cost(DIV_MAX - 1) > env.level_budget[1] && aim_cost(DIV_MAX) <= env.level_budget[1],
             "test set-up: level 1 must fit divider 16 and not 15");
    latency = 30;
    measure_clocks();

    // Window: the pulses, the dead cycles after them and 4 idle cycles
    window_len = ((order == CAPTURE_FULL) ? 1 : 2) + aim_after + 4;
    targets    = aim_div + aim_before + window_len;

    // Calibration on throttles aimed at the middle of the launch period
    for (int i = 0; i < 12 && lead_samples.size() < 3; i++) begin
      aim_once(1'b0, (aim_div + aim_before) / 2, order);
    end
    tb_check(lead_samples.size() != 0, "aim: no throttle was seen taken inside a launch period, no calibration");

    // Every cycle, throttles until the cycle is seen where a launch period
    // can show it, then pauses
    for (int t = 0; t < int'(targets); t++) begin
      int tries = 0;
      do begin
        aim_once(1'b0, t, order);
        tries++;
      end while (t <= int'(aim_div + aim_before) - 2 && !lp_hits.exists(t) && tries < 12);
    end
    for (int t = 0; t < int'(targets); t++) begin
      aim_once(1'b1, t, order);
      aim_once(1'b1, t, order);
    end

    // Last session to its end
    if (aim_sess != null) begin
      env.wait_records(3000000);
    end
    aim_report(targets);
  endtask

  // A fresh session whenever the current one is near its end
  task aim_session(capture_order_e order);
    if (aim_sess != null && aim_sess.t_record == 0
        && watch[AIM_PART].count_of(aim_sess) + 40 < aim_sess.pattern_count) begin
      return;
    end
    if (aim_sess != null) begin
      env.wait_records(3000000);
    end
    aim_sess = los_session(AIM_PART, AIM_LEN, 400, aim_div, order, aim_before, aim_after);
    aim_sess.window_exp = 5'd3;
    env.launch(aim_sess);
    aim_done.push_back(aim_sess);
    while (!(env.parts[AIM_PART].cur_sess == aim_sess && watch[AIM_PART].count_of(aim_sess) > 2)) begin
      @(posedge env.sys.clk_i);
    end
  endtask

  // Waits for a load start after a whole load at the target divider
  task wait_steady(output longint unsigned anchor);
    lhs_los_watch w = watch[AIM_PART];
    int unsigned  n = 0;
    forever begin
      int unsigned seen = w.launches.size();
      while (w.launches.size() == seen && n < 200000) begin
        @(negedge w.vif.clk_i);
        n++;
      end
      if (w.launches[$].load_len == AIM_LEN * aim_div + aim_before || n >= 200000) begin
        break;
      end
    end
    while (w.vif.scan_en === 1'b1 && n < 200000) begin
      @(negedge w.vif.clk_i);
      n++;
    end
    while (w.vif.scan_en !== 1'b1 && n < 200000) begin
      @(negedge w.vif.clk_i);
      n++;
    end
    tb_check(n < 200000, "aim: the session never ran a whole load at its target divider");
    anchor = w.load_start;
  endtask

  // Clock grid of the power request
  task measure_clocks();
    time first;
    @(negedge env.pwr.vif.clk_c_i);
    first = $time;
    @(negedge env.pwr.vif.clk_c_i);
    central_period = $time - first;
    central_fall   = $time;
    @(posedge env.pwr.vif.clk_i);
    first = $time;
    @(posedge env.pwr.vif.clk_i);
    pwr_period = $time - first;
  endtask

  // A request started just after the power-clock rise at rise raises its
  // request at the first central falling edge after the next rise. A falling
  // edge on that rise is ambiguous and returns 0.
  function longint request_edge(time rise);
    longint next = longint'(rise + pwr_period);
    longint past = (next - longint'(central_fall)) % longint'(central_period);
    return (past == 0) ? 0 : next + longint'(central_period) - past;
  endfunction

  // Time of the falling edge that starts watch cycle c
  function longint cycle_time(lhs_los_watch w, longint unsigned c);
    return longint'(w.last_t) + (longint'(c) - longint'(w.cycle)) * longint'(w.period_ps);
  endfunction

  // Lead from the request edge to the start of the cycle where the rate is
  // taken. Every lead in [min, max) of the measured ones gives the same
  // landing, so the middle is aimed at. Before a landing is measured the
  // latency guess stands in for it.
  function void lead_window(longint period, output longint mid, output longint margin);
    time    range[$];
    longint lo;
    longint hi;
    if (lead_samples.size() == 0) begin
      mid    = longint'(latency) * period;
      margin = period / 2;
      return;
    end
    range = lead_samples.min();
    lo    = longint'(range[0]);
    range = lead_samples.max();
    hi    = longint'(range[0]);
    mid    = (lo + hi) / 2;
    margin = ((hi - lo) / 2 > period / 4) ? (hi - lo) / 2 : period / 4;
  endfunction

  // One cut aimed so that it reaches the engine at cycle t of the launch
  // period of a later load (t past the period lies in the window)
  task aim_once(bit pause, int t, capture_order_e order);
    lhs_los_watch    w = watch[AIM_PART];
    longint unsigned anchor;
    longint unsigned period_start;
    longint          period;
    longint          mid;
    longint          margin;
    longint          target;
    longint          edge_at;
    longint          t_req;
    int unsigned     seen;
    int unsigned     normal;
    int unsigned     loads;
    int              est;
    int unsigned     history;
    int unsigned     waited;
    lhs_los_launch   l;
    string           where;

    aim_session(order);
    normal = aim_div + aim_before;
    period = longint'(w.period_ps);
    lead_window(period, mid, margin);

    // First load whose request grid meets the target
    loads = 0;
    forever begin
      bit go = 1'b0;
      wait_steady(anchor);
      period_start = anchor + (AIM_LEN - 1) * aim_div;
      target       = cycle_time(w, period_start + longint'(t)) - mid;
      loads++;

      // Past AIM_LOADS loads the nearest edge after the target is taken
      if (loads > AIM_LOADS) begin
        margin = longint'(pwr_period);
      end
      forever begin
        @(posedge env.pwr.vif.clk_i);
        edge_at = request_edge($time);
        if (edge_at == 0 || edge_at < target - margin) begin
          continue;
        end
        go = (edge_at <= target + margin);
        break;
      end
      if (go) begin
        break;
      end
    end
    seen = w.launches.size();

    // Request edge
    history = env.pwr.history.size();
    fork
      env.pwr.request(pause ? 0 : 1);
    join_none
    while (env.pwr.history.size() == history) begin
      @(negedge w.vif.clk_i);
    end
    t_req = longint'(env.pwr.history[history].t_req);
    tb_check(t_req == edge_at, $sformatf("aim: request edge at %0d ps, the clocks give %0d ps", t_req, edge_at));
    est = int'((t_req + mid - cycle_time(w, period_start) + period / 2 + 64 * period) / period) - 64;
    while (!env.pwr.history[history].done) begin
      @(negedge w.vif.clk_i);
    end

    // A paused session resumes only once the budget returns
    if (pause) begin
      repeat (2 * DIV_MAX) @(negedge w.vif.clk_i);
      env.pwr.request(NUM_LEVELS - 1);
    end

    // The launch period and window of the aimed load
    waited = 0;
    while (w.launches.size() == seen && waited < 20000) begin
      @(negedge w.vif.clk_i);
      waited++;
    end
    if (w.launches.size() == seen) begin
      tb_error("aim: no launch edge followed the aimed cut");
      if (!pause) begin
        env.pwr.request(NUM_LEVELS - 1);
      end
      return;
    end
    l = w.launches[seen];
    while (l.tail < 0 && waited < 20000) begin
      @(negedge w.vif.clk_i);
      waited++;
    end
    // Until a throttle shows its cycle, an early or late landing moves the
    // latency estimate
    where = "";
    if (l.load_len - l.period_len != (AIM_LEN - 1) * aim_div) begin
      where = "early";
      pause_early += pause;
      if (!pause && latency > 2) begin
        latency -= 2;
      end
    end else if (l.period_len == normal) begin
      where = "late";
      if (!pause && t < int'(normal) - 1) begin
        latency += 2;
      end
      if (pause) begin
        pause_in_tail += (l.tail > int'(aim_after) + 5);
      end else begin
        throttle_late++;
      end
    end else if (!pause) begin
      // Taken in cycle k, the period restarts in the cycle after it, and
      // a throttle at the boundary before the period gives k = -1
      int k = int'(l.period_len) - int'(DIV_MAX + aim_before) - 1;
      tb_check(k >= -1 && k <= int'(normal) - 2,
               $sformatf("PAR-34: a launch period of %0d cycles after a throttle to divider 16, %0d or %0d to %0d expected",
                         l.period_len, normal, DIV_MAX + aim_before, DIV_MAX + aim_before + normal - 1));
      if (k >= 0 && k <= int'(normal) - 2) begin
        where = $sformatf("period cycle %0d", k);
        lp_hits[k] = lp_hits.exists(k) ? lp_hits[k] + 1 : 1;
        lead_samples.push_back(time'(cycle_time(w, l.period_start + longint'(k)) - t_req));
      end else begin
        where = "at the boundary before the period";
        if (lead_samples.size() == 0 && latency > 2) begin
          latency -= 2;
        end
      end
    end else begin
      tb_check(l.period_len > DIV_MAX + aim_before,
               $sformatf("PAR-34: a launch period of %0d cycles after a pause, %0d or more than %0d expected",
                         l.period_len, normal, DIV_MAX + aim_before));
      where = "period";
      pause_in_period++;
    end
    if (est == t) begin
      string key = $sformatf("%s %0d", pause ? "pause" : "throttle", t);
      aimed_hits[key] = aimed_hits.exists(key) ? aimed_hits[key] + 1 : 1;
    end
    tb_info($sformatf("aim: %s aimed at cycle %0d after %0d loads, estimate %0d, landed %s (launch period %0d cycles, tail %0d)",
                      pause ? "pause" : "throttle", t, loads, est, where, l.period_len, l.tail));

    // A throttle's budget returns once the window has passed
    if (!pause) begin
      env.pwr.request(NUM_LEVELS - 1);
    end
  endtask

  task aim_report(int unsigned targets);
    int unsigned missed_aims = 0;
    longint      mid;
    longint      margin;
    lead_window(longint'(watch[AIM_PART].period_ps), mid, margin);
    tb_info($sformatf("aim: lead %0d ps within %0d ps from %0d samples, pauses in the launch period %0d, after the last pulse %0d, early %0d, throttles after the period %0d",
                      mid, margin, lead_samples.size(), pause_in_period, pause_in_tail, pause_early, throttle_late));
    for (int k = 0; k <= int'(aim_div + aim_before) - 2; k++) begin
      tb_check(lp_hits.exists(k),
               $sformatf("PAR-34: no throttle was seen taken in cycle %0d of a launch period", k));
    end
    for (int t = 0; t < int'(targets); t++) begin
      if (!aimed_hits.exists($sformatf("throttle %0d", t))) missed_aims++;
      if (!aimed_hits.exists($sformatf("pause %0d", t))) missed_aims++;
    end
    tb_info($sformatf("aim: %0d of %0d cycle and kind pairs had no cut whose estimated arrival was exact",
                      missed_aims, 2 * targets));
    tb_check(pause_in_period > 0, "PAR-34: no pause was taken in a launch period");
    tb_check(pause_in_tail > 0, "PAR-34: no pause was taken after the last capture pulse of a window");
    tb_check(throttle_late > 0, "PAR-34: no throttle aimed at the window was taken after it");
    tb_check(watch[AIM_PART].pulses_checked > 0, "aim: no capture pulse was checked");
    check_launch_counts(aim_done);
  endtask

  // ===========================================================================
  // Budget cut below a LOS session's divider-16 price
  // ===========================================================================

  // The cut fits the LOC session of the same base at divider 16 but not the
  // LOS one, so only the LOS price pauses it. It stays paused with no token
  // held and no shift until the budget returns, then passes.
  task run_cut_below();
    lhs_session  los;
    lhs_session  loc;
    int unsigned cut;
    longint unsigned active;
    logic [31:0] st;
    logic [31:0] tokens;
    env.base[3] = 40;
    env.base[9] = 40;
    cut = (lhs_ref_model::cost(40, factor_of(LAUNCH_LOC, TOGGLE_PLAIN), DIV_MAX)
           + lhs_ref_model::cost(40, factor_of(LAUNCH_LOS, TOGGLE_PLAIN), DIV_MAX)) / 2;
    env.level_budget[0] = cut;
    setup();
    env.sb.strict_timing = 1'b0;
    tb_check(lhs_ref_model::cost(40, factor_of(LAUNCH_LOS, TOGGLE_PLAIN), DIV_MAX) > cut,
             "test set-up: the LOS session fits the cut at divider 16");

    los = los_session(3, 30, 30, 16, CAPTURE_FULL_HALF, 4, 4);
    env.launch(los);
    wait_shifts_los(3, 100);
    env.pwr.request(0);
    repeat (400) @(posedge env.sys.clk_i);
    active = env.parts[3].last_active;
    for (int k = 0; k < 4; k++) begin
      repeat (500) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(3 * 4), st);
      env.apb.rd(lhs_env::R_PART_TOKENS + 12'(3 * 4), tokens);
      tb_check(st[13] === 1'b1 && tokens[12:0] == 0,
               $sformatf("TOK-25: LOS session PAUSED %b with %0d tokens under a cut to %0d below its price %0d",
                         st[13], tokens[12:0], cut,
                         lhs_ref_model::cost(40, factor_of(LAUNCH_LOS, TOGGLE_PLAIN), DIV_MAX)));
    end
    tb_check(env.parts[3].last_active == active, "TOK-25: the LOS session shifted under a budget below its price");

    // A LOC session of the same base runs under the same budget
    loc = plain_session(9, 20, 6, 8, CAPTURE_FULL);
    env.launch(loc);
    while (loc.t_record == 0) begin
      repeat (1000) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
    tb_check(loc.seen_status == STATUS_PASS, "TOK: a LOC session that fits the cut did not pass");
    tb_check(env.parts[3].last_active == active, "TOK-25: the LOS session shifted under a budget below its price");
    env.pwr.request(NUM_LEVELS - 1);
    env.wait_records(3000000);
  endtask

  task wait_shifts_los(int unsigned p, int unsigned n);
    int unsigned start = env.parts[p].shifts[0];
    int unsigned waited = 0;
    while (env.parts[p].shifts[0] < start + n && waited < 400000) begin
      @(posedge env.sys.clk_i);
      waited++;
    end
    tb_check(env.parts[p].shifts[0] >= start + n, $sformatf("partition %0d never shifted", p));
  endtask

  // ===========================================================================
  // Quiesce timeout
  // ===========================================================================

  task run_quiesce_los();
    lhs_session  s;
    logic [31:0] v;
    setup();
    s = los_session(10, 10, 4, 6, CAPTURE_FULL);
    env.parts[10].qack_mode = QACK_NEVER;
    s.want_status      = STATUS_QUIESCE_TIMEOUT;
    env.sb.check_loads = 1'b0;
    env.launch(s);
    env.wait_records(2000000);
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[10] === 1'b1, "SES: partition not held after a LOS session's quiesce timeout");
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_QUIESCE_TIMEOUT] === 1'b1, "REG: QUIESCE_TIMEOUT not set after a timeout");
    tb_check(env.parts[10].violations == 0 && env.parts[10].shifts[0] == 0,
             "PART: scan after a quiesce timeout");
    env.sw_release(10);
    repeat (3000) @(posedge env.sys.clk_i);
    env.parts[10].qack_mode = QACK_NORMAL;
    s = los_session(10, 10, 4, 6, CAPTURE_HALF);
    env.launch(s);
    env.wait_records(2000000);
  endtask

  // ===========================================================================
  // LOS with ORDER HALF_FULL
  // ===========================================================================

  // The descriptor check refuses it before the partition is touched, at
  // every divider and mode. The same descriptor under a LOC command runs.
  task run_half_full();
    lhs_session  bad[$];
    lhs_session  good;
    logic [31:0] v;
    setup();
    for (int i = 0; i < 4; i++) begin
      lhs_session s = los_session(2 + 3 * i, tb_range(1, 20), tb_range(1, 8), tb_range(4, 16), CAPTURE_HALF_FULL);
      s.mode = toggle_mode_e'(i);
      s.flush = (i == 1);
      s.size_arrays();
      env.prepare(s);
      s.exp_status = STATUS_BAD_DESCRIPTOR;
      env.launch_prepared(s);
      bad.push_back(s);
    end
    env.wait_records(1000000);
    foreach (bad[i]) begin
      int unsigned p = bad[i].part;
      tb_check(env.parts[p].sessions_seen == 0 && env.parts[p].seq_log.size() == 0,
               $sformatf("SES-8: partition %0d was quiesced for a LOS session with ORDER HALF_FULL", p));
      tb_check(env.parts[p].shifts[0] == 0 && env.parts[p].captures_full == 0 && env.parts[p].captures_half == 0,
               $sformatf("SES-8: partition %0d moved for a LOS session with ORDER HALF_FULL", p));
    end
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_BAD_DESCRIPTOR] === 1'b1, "REG: BAD_DESCRIPTOR not set by LOS with HALF_FULL");

    // Same order under LOC, and the refused partition serves a LOS session
    good = plain_session(bad[0].part, 8, 4, 8, CAPTURE_HALF_FULL);
    env.launch(good);
    good = los_session(bad[1].part, 8, 4, 8, CAPTURE_FULL_HALF);
    env.launch(good);
    env.wait_records(1000000);
  endtask

  // ===========================================================================
  // Periodic LOS template and the merge rule
  // ===========================================================================

  task write_template(int unsigned p, lhs_session t, bit kind, bit launch, int unsigned period);
    env.apb.wr(lhs_env::R_TEMPLATE_CMD + 12'(p * 4), {11'h0, t.target_div, 2'h0, launch, kind, 2'h0, t.mode, 8'h0});
    env.apb.wr(lhs_env::R_TEMPLATE_ADDR + 12'(p * 4), t.desc_addr);
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period));
  endtask

  task read_merged(output int unsigned merged);
    logic [31:0] v;
    env.apb.rd(lhs_env::R_TRIG_MERGED, v);
    merged = v[15:0];
  endtask

  task run_for(int unsigned cycles);
    longint unsigned t0 = env.cycle;
    while (env.cycle - t0 < cycles) begin
      @(posedge env.sys.clk_i);
    end
  endtask

  task drain_template(int unsigned p);
    env.drain_ring();
    while (env.parts[p].template_runs.size() != 0 || env.parts[p].running) begin
      repeat (2000) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
  endtask

  // REG-13 to REG-15: a LOS template alone, its records and merged
  // triggers adding up to the expiries, each record checked against the
  // model with its LAUNCH bit
  task run_periodic_los();
    lhs_session  t;
    logic [31:0] v;
    int unsigned merged;
    int unsigned p = 17;
    int unsigned period = 500;
    int unsigned expiries = 8;
    setup();
    t = los_session(p, 24, 6, 16, CAPTURE_FULL_HALF, 1, 3);
    env.prepare(t);
    t.reused = 1'b1;
    env.parts[p].template = t;
    env.sys.part_clk_en[p] = 1'b1;
    write_template(p, t, 1'b0, 1'b1, 0);
    env.apb.rd(lhs_env::R_TEMPLATE_CMD + 12'(p * 4), v);
    tb_check(v[13] === 1'b1 && v[12] === 1'b0,
             $sformatf("REG: TEMPLATE_CMD %08h after a write of a LOS logic template", v));
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period));
    run_for(expiries * period + period / 2);
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'h0);
    repeat (20000) @(posedge env.sys.clk_i);
    drain_template(p);
    read_merged(merged);
    tb_info($sformatf("periodic LOS: %0d records, %0d merged", env.sb.records_of[p], merged));
    tb_check(env.sb.records_of[p] + merged == expiries,
             $sformatf("REG-13, REG-15: %0d records and %0d merged triggers, %0d expiries", env.sb.records_of[p],
                       merged, expiries));
    tb_check(env.sb.records_of[p] > 1 && merged > 0, "REG-15: the periodic LOS test saw no merge or one session");
    tb_check(watch[p].launches.size() == env.sb.records_of[p] * t.pattern_count,
             $sformatf("PAR-32: %0d launch edges for %0d template runs of %0d patterns", watch[p].launches.size(),
                       env.sb.records_of[p], t.pattern_count));
    env.parts[p].template = null;
  endtask

  // REG-15, REG-17: partition MERGE_PART shares a conflict group with
  // BLOCK_PART, which runs a long session, so a command pushed for it
  // waits. A trigger merges only with a queued command of its own kind and
  // launch kind: against a queued LOS command a LOC template's first
  // trigger enters and its second merges, and the same the other way round.
  // A LOS template against a queued LOS command merges every trigger.
  localparam int unsigned MERGE_PART = 21;
  localparam int unsigned BLOCK_PART = 22;

  task run_merge();
    int unsigned period = 3000;
    setup();
    env.cgroup[0] = 24'h60_0000;
    env.program_all();
    merge_case(LAUNCH_LOS, LAUNCH_LOC, period);
    merge_case(LAUNCH_LOC, LAUNCH_LOS, period);
    merge_case(LAUNCH_LOS, LAUNCH_LOS, period);
  endtask

  task merge_case(launch_e queued, launch_e template, int unsigned period);
    lhs_session  blocker;
    lhs_session  waiting;
    lhs_session  t;
    int unsigned merged0;
    int unsigned merged;
    int unsigned records0;
    int unsigned want_merged;
    int unsigned want_records;
    int unsigned p = MERGE_PART;

    t = plain_session(p, 8, 3, 8, CAPTURE_FULL);
    t.set_launch(template);
    env.prepare(t);
    t.reused = 1'b1;
    env.parts[p].template = t;

    blocker = plain_session(BLOCK_PART, 256, 8, 16, CAPTURE_FULL);
    env.launch(blocker);
    while (!env.parts[BLOCK_PART].running) begin
      @(posedge env.sys.clk_i);
    end
    waiting = (queued == LAUNCH_LOS) ? los_session(p, 8, 3, 8, CAPTURE_HALF) : plain_session(p, 8, 3, 8, CAPTURE_HALF);
    env.launch(waiting);
    records0 = env.sb.records_of[p];
    read_merged(merged0);

    write_template(p, t, 1'b0, template == LAUNCH_LOS, period);
    run_for(2 * period + period / 2);
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'h0);
    tb_check(env.parts[BLOCK_PART].running, "merge: the blocking session ended before the triggers were counted");
    read_merged(merged);
    want_merged  = (queued == template) ? 2 : 1;
    want_records = (queued == template) ? 1 : 2;
    tb_check(merged - merged0 == want_merged,
             $sformatf("REG-15: %0d of 2 triggers of a %s template merged with a queued %s command, %0d expected",
                       merged - merged0, template.name(), queued.name(), want_merged));
    env.wait_records(3000000);
    drain_template(p);
    tb_check(env.sb.records_of[p] - records0 == want_records,
             $sformatf("REG-15: %0d records on partition %0d, %0d expected", env.sb.records_of[p] - records0, p,
                       want_records));
    env.parts[p].template = null;
  endtask

  // ===========================================================================
  // Review row LS2: a memory template with the launch bit set
  // ===========================================================================

  // The template is written with KIND and LAUNCH set, and reads back with
  // LAUNCH clear. With a memory command of the partition queued behind a
  // conflict group, every trigger merges into it, and the only memory
  // session that runs is the pushed one. The pushed command also carries
  // the launch bit in the second case, which the queue must store as 0.
  task run_mem_template();
    int unsigned period = 2500;
    int unsigned p = MERGE_PART;
    logic [31:0] v;
    setup_mem();
    env.cgroup[0] = 24'h60_0000;
    env.program_all();
    for (int c = 0; c < 2; c++) begin
      lhs_session  t;
      lhs_session  blocker;
      lhs_session  waiting;
      int unsigned merged0;
      int unsigned merged;
      int unsigned records0;

      t = mem_session(p, small_desc(2, 3), 6);
      env.prepare(t);
      t.reused = 1'b1;
      env.parts[p].template = t;

      blocker = plain_session(BLOCK_PART, 256, 8, 16, CAPTURE_FULL);
      env.launch(blocker);
      while (!env.parts[BLOCK_PART].running) begin
        @(posedge env.sys.clk_i);
      end
      waiting = mem_session(p, small_desc(1, 3), 8);
      waiting.launch = (c == 1) ? LAUNCH_LOS : LAUNCH_LOC;
      env.launch(waiting);
      waiting.launch = LAUNCH_LOC;
      records0 = env.sb.records_of[p];
      read_merged(merged0);

      write_template(p, t, 1'b1, 1'b1, 0);
      env.apb.rd(lhs_env::R_TEMPLATE_CMD + 12'(p * 4), v);
      tb_check(v[13] === 1'b0 && v[12] === 1'b1,
               $sformatf("LS2, REG: TEMPLATE_CMD %08h after a memory template written with LAUNCH set", v));
      env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period));
      run_for(3 * period + period / 2);
      env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'h0);
      tb_check(env.parts[BLOCK_PART].running, "LS2: the blocking session ended before the triggers were counted");
      read_merged(merged);
      tb_check(merged - merged0 == 3,
               $sformatf("LS2, REG-15: %0d of 3 memory triggers with LAUNCH written 1 merged into the queued memory command%s",
                         merged - merged0, (c == 1) ? " pushed with LAUNCH 1" : ""));
      env.wait_records(3000000);
      drain_template(p);
      tb_check(env.sb.records_of[p] - records0 == 1,
               $sformatf("LS2: %0d memory sessions ran on partition %0d, expected the pushed one alone",
                         env.sb.records_of[p] - records0, p));
      env.parts[p].template = null;
    end
  endtask

  // ===========================================================================
  // LOC, LOS and memory sessions together
  // ===========================================================================

  // Random traffic over every partition with budget cuts, commits that
  // change the LOS factors and base costs, and conflict groups. The token
  // monitor prices every session with its own launch kind, and the LOS
  // factors stay above the LOC ones.
  task run_mixed();
    bit          cutting;
    int unsigned n_los;
    int unsigned n_loc;
    int unsigned n_mem;
    lhs_session  all[$];
    env.cgroup[0] = 24'h00_0303;
    env.cgroup[1] = 24'h30_0030;
    env.cgroup[2] = 24'h0c_4000;
    setup_mem();
    env.sb.strict_timing = 1'b0;
    env.axi.lat_max      = 60;
    cutting = 1'b1;
    fork
      begin
        while (cutting) begin
          repeat (tb_range(300, 2000)) @(posedge env.sys.clk_i);
          if (!cutting) break;
          env.pwr.request(LEVEL_W'(tb_range(0, 3)));
          repeat (tb_range(50, 600)) @(posedge env.sys.clk_i);
          env.pwr.request(NUM_LEVELS - 1);
        end
      end
      begin
        for (int round = 0; round < 3 && cutting; round++) begin
          repeat (tb_range(4000, 9000)) @(posedge env.sys.clk_i);
          mixed_commit(round);
        end
      end
    join_none
    for (int i = 0; i < 40; i++) begin
      int unsigned p = tb_range(0, NUM_PART - 1);
      int unsigned kind = tb_range(0, 9);
      lhs_session  s;
      while (env.sb.pending[p].size() > 1) begin
        p = tb_range(0, NUM_PART - 1);
      end
      if (kind < 2) begin
        s = random_mem_session(p, 2, 3);
        n_mem++;
      end else begin
        s = new();
        s.max_len      = 24;
        s.max_patterns = 10;
        if (!s.randomize() with { part == p; }) begin
          tb_error("session randomization failed");
        end
        if (kind < 6) begin
          s.set_launch(LAUNCH_LOS);
          n_los++;
        end else begin
          n_loc++;
        end
      end
      env.launch(s);
      all.push_back(s);
      repeat (tb_range(0, 600)) @(posedge env.sys.clk_i);
    end
    env.wait_records(4000000);
    cutting = 1'b0;
    tb_info($sformatf("mixed: %0d LOS, %0d LOC and %0d memory sessions, %0d port token samples, largest %0d",
                      n_los, n_loc, n_mem, env.token_checks, env.token_max_seen));
    tb_check(env.token_checks > 0, "mixed: the token monitor never ran");
    check_launch_counts(all);
  endtask

  // TOK-28 to TOK-30 with the eight factors: the LOS factors rise further
  // above the LOC ones and base costs move. While the commit is pending the
  // port check uses the lower of old and new values.
  task mixed_commit(int unsigned round);
    int unsigned new_los[NUM_MODES];
    int unsigned new_base[NUM_PART];
    for (int m = 0; m < NUM_MODES; m++) begin
      new_los[m] = factor_of(LAUNCH_LOC, toggle_mode_e'(m)) + tb_range(1, 4 + round);
      if (new_los[m] > 15) begin
        new_los[m] = 15;
      end
      env.apb.wr(lhs_env::R_MODE_FACTOR + 12'((NUM_MODES + m) * 4), 32'(new_los[m]));
    end
    for (int p = 0; p < NUM_PART; p++) begin
      new_base[p] = (round % 2 == 0) ? env.base[p] + 10 : env.base[p] - 5;
      env.apb.wr(lhs_env::R_BASE_COST + 12'(p * 4), 32'(new_base[p]));
    end
    env.tables_changing = 1'b1;
    for (int m = 0; m < NUM_MODES; m++) begin
      if (new_los[m] < factor_of(LAUNCH_LOS, toggle_mode_e'(m))) begin
        set_factor(LAUNCH_LOS, toggle_mode_e'(m), new_los[m]);
      end
    end
    for (int p = 0; p < NUM_PART; p++) begin
      if (new_base[p] < env.base[p]) begin
        env.base[p] = new_base[p];
      end
    end
    env.commit();
    for (int m = 0; m < NUM_MODES; m++) begin
      set_factor(LAUNCH_LOS, toggle_mode_e'(m), new_los[m]);
    end
    for (int p = 0; p < NUM_PART; p++) begin
      env.base[p] = new_base[p];
    end
    env.tables_changing = 1'b0;
    for (int m = 0; m < 2 * NUM_MODES; m++) begin
      logic [31:0] v;
      launch_e     l = launch_e'(m / NUM_MODES);
      env.apb.rd(lhs_env::R_MODE_FACTOR + lhs_env::R_IN_FORCE + 12'(m * 4), v);
      tb_check(v == 32'(factor_of(l, toggle_mode_e'(m % NUM_MODES))),
               $sformatf("REG-18: MODE_FACTOR_IF %0d reads %0d after the commit, %0d written", m, v,
                         factor_of(l, toggle_mode_e'(m % NUM_MODES))));
    end
  endtask

  // ===========================================================================
  // Review row LS1: stalls in a LOS session
  // ===========================================================================

  // Divider 4, ORDER FULL_HALF, a window every pattern. With +STALL=expected
  // the reads of expected signatures are held back until the signature
  // buffer is full, with +STALL=seed the seed reads of a reseeded session.
  // Every stall must be taken after the last capture pulse of a window, so
  // the at-speed checks stay clean and the signature matches the model.
  task run_stall();
    string       what;
    lhs_session  s;
    lhs_session  all[$];
    bit          slow;
    int unsigned tail;
    if (!$value$plusargs("STALL=%s", what)) begin
      what = "expected";
    end
    setup();

    // Seeds: 800 words, more than the seed memory holds, so the refills
    // are the ones held back
    s = los_session(12, (what == "seed") ? 1 : 3, (what == "seed") ? 400 : 160, 4, CAPTURE_FULL_HALF, 2, 1);
    s.window_exp = '0;
    if (what == "seed") begin
      s.reseed    = 1'b1;
      s.mask_mode = MASK_PRPG;
    end
    s.size_arrays();
    env.prepare(s);
    slow = 1'b1;
    fork
      hold_reads(s, what == "seed", slow);
    join_none
    env.launch_prepared(s);
    all.push_back(s);
    env.wait_records(3000000);
    slow = 1'b0;
    tail = watch[12].longest_tail(s);
    tb_info($sformatf("stall (%s): longest time from the last capture pulse to the next load %0d cycles", what, tail));
    tb_check(tail > 100, $sformatf("LS1: no stall was seen after a window (longest tail %0d cycles), test set-up", tail));
    check_launch_counts(all);
  endtask

  // Reads of the held block get a long latency, set at the falling edge
  // before the address handshake that the AXI model samples
  task hold_reads(lhs_session s, bit seeds, ref bit slow);
    logic [31:0] lo = seeds ? s.seed_addr : s.expect_addr;
    logic [31:0] hi = seeds ? s.seed_addr + 32'(s.seeds.size() * 8) : s.expect_addr + 32'(s.expected.size() * 8);
    int unsigned base_min = env.axi.lat_min;
    int unsigned base_max = env.axi.lat_max;
    while (slow) begin
      @(negedge env.axi.vif.clk_i);
      if (env.axi.vif.arvalid === 1'b1 && env.axi.vif.araddr >= lo && env.axi.vif.araddr < hi) begin
        env.axi.lat_min = seeds ? 3000 : 1500;
        env.axi.lat_max = seeds ? 3500 : 2000;
      end else begin
        env.axi.lat_min = base_min;
        env.axi.lat_max = base_max;
      end
    end
    env.axi.lat_min = base_min;
    env.axi.lat_max = base_max;
  endtask

endclass

// =============================================================================
// Resets in mid-LOS session
// =============================================================================

// The reset tests of lhs_test_reset with LOS sessions, the reset placed
// just after a launch edge of the victim, inside its window
class lhs_test_los_reset extends lhs_test_reset;

  lhs_los_watch watch;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    lhs_session victim;
    lhs_session other;
    lhs_test_los los;
    los = new(env, name);
    los.los_tables();
    setup();
    watch = new(env.parts[5]);
    fork
      watch.run();
    join_none
    victim = los.los_session(5, 40, 40, 8, CAPTURE_FULL_HALF, 3, 2);
    other  = los.los_session(9, 12, 6, 6, CAPTURE_HALF, 0, 4);
    env.launch(victim);
    env.launch(other);
    wait_shifting(5, 20);
    begin
      int unsigned seen = watch.launches.size();
      while (watch.launches.size() == seen) begin
        @(negedge env.parts[5].vif.clk_i);
      end
    end
    case (name)
      "los_reset_central": run_central(victim, other);
      "los_reset_engine":  run_engine(victim);
      default:             run_por(victim);
    endcase
    recover_los(victim.part, los);
  endtask

  task recover_los(int unsigned p, lhs_test_los los);
    lhs_session s = los.los_session(p, 9, 3, 5, CAPTURE_FULL, 7, 0);
    env.launch(s);
    env.wait_records(2000000);
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_los_test(string name, lhs_env env);
  lhs_test_los       t;
  lhs_test_los_reset r;
  if (name inside {"los_reset_central", "los_reset_engine", "los_reset_por"}) begin
    r = new(env, name);
    return r;
  end
  if (!(name inside {"los_shapes", "los_long", "los_features", "los_reseed_one", "los_aim", "los_cut_below", "los_quiesce",
                     "los_half_full", "los_periodic", "los_merge", "los_mem_template", "los_mixed", "los_stall"})) begin
    return null;
  end
  t = new(env, name);
  return t;
endfunction

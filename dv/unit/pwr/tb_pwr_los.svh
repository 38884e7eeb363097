// =============================================================================
// tb_pwr_los.svh
// Launch-off-shift sessions priced with their own factors
// =============================================================================

  // ===========================================================================
  // Scenario
  // ===========================================================================

  // Every partition has a base of 40, so a session with factor f costs 5f at
  // divider 16, 10f at divider 8 and 20f at divider 4.
  localparam int LOS_SESSIONS = 6;

  // Held amount of a session with factor f at divider d, with base 40
  function automatic int los_cost(int f, int d);
    return (40 * f * ((256 + d - 1) / d) + 127) / 128;
  endfunction

  task automatic los_check(string name, int factors[LOS_SESSIONS], int divs[LOS_SESSIONS]);
    for (int p = 0; p < LOS_SESSIONS; p++) begin
      if (eng_div[p] != divs[p] || int'(held[p]) != los_cost(factors[p], divs[p])) begin
        fail($sformatf("%s: partition %0d at divider %0d holding %0d, expected factor %0d at %0d: %0d",
                       name, p, eng_div[p], held[p], factors[p], divs[p],
                       los_cost(factors[p], divs[p])));
      end
    end
  endtask

  // Six sessions, four LOS and two LOC. Their factors are chosen so that a
  // LOS factor lies above and below its LOC entry, and so that the pre-load
  // floor differs between factor(LOC, PLAIN) and factor(LOS, PLAIN). Commits
  // then change LOS factors under the running sessions before and after
  // their first load, and a cut and its release reprice the loaded sessions
  // through throttles and raises.
  task automatic run_los();
    int launches[LOS_SESSIONS];
    int modes[LOS_SESSIONS];
    int targets[LOS_SESSIONS];
    int want[LOS_SESSIONS];
    lhs_tables_t next;

    launches = '{1, 1, 1, 0, 0, 1};
    modes    = '{TOGGLE_PLAIN, TOGGLE_HALF, TOGGLE_QUART, TOGGLE_HALF, TOGGLE_PLAIN, TOGGLE_EIGHT};
    targets  = '{4, 4, 4, 4, 8, 8};

    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p]  = 10'd40;
      tables.mbase[p] = 10'd40;
    end
    tables.factor[LAUNCH_LOC] = '{4'd1, 4'd2, 4'd4, 4'd8};
    tables.factor[LAUNCH_LOS] = '{4'd1, 4'd6, 4'd2, 4'd12};
    tables.level_budget    = '{default: 10'd1023};
    tables.level_budget[1] = 10'd300;
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 400000;
    run_max                = 400000;
    auto_load              = 1'b0;
    reset_dut();

    // Admission: LOS PLAIN 12 lies above the floor of 8, every other session
    // starts at the floor, LOS HALF 2 and LOS EIGHT 1 included
    want = '{12, 8, 8, 8, 8, 8};
    for (int p = 0; p < LOS_SESSIONS; p++) begin
      forced_part   = p;
      forced_kind   = 1'b0;
      forced_launch = launches[p];
      forced_mode   = modes[p];
      forced_target = targets[p];
      wait_live(p);
      forced_part = -1;
      if (int'(held[p]) != los_cost(want[p], DIV_MAX)) begin
        fail($sformatf("partition %0d admitted holding %0d, start cost %0d", p, held[p],
                       los_cost(want[p], DIV_MAX)));
      end
      tick(20);
    end
    forced_launch = 0;
    tick(3000);
    los_check("before the first load", want, targets);

    // LOS PLAIN falls below the floor and LOS HALF rises above it, before
    // any load: 0 and 2 stay at the floor, 1 rises to 10
    next = tables;
    next.factor[LAUNCH_LOS][TOGGLE_PLAIN] = 4'd5;
    next.factor[LAUNCH_LOS][TOGGLE_HALF]  = 4'd10;
    next.factor[LAUNCH_LOS][TOGGLE_QUART] = 4'd7;
    next.factor[LAUNCH_LOC][TOGGLE_HALF]  = 4'd3;
    commit(next);
    check_repriced("LOS commit before the load");
    want = '{8, 10, 8, 8, 8, 8};
    los_check("LOS commit before the load", want, targets);

    // First load of every session, then a commit of LOS factors alone
    for (int p = 0; p < LOS_SESSIONS; p++) begin
      eng_load[p] = 1'b1;
    end
    tick(50);
    next = tables;
    next.factor[LAUNCH_LOS][TOGGLE_PLAIN] = 4'd14;
    next.factor[LAUNCH_LOS][TOGGLE_HALF]  = 4'd1;
    next.factor[LAUNCH_LOS][TOGGLE_EIGHT] = 4'd3;
    commit(next);
    check_repriced("LOS commit after the load");
    want = '{14, 1, 7, 3, 8, 3};
    los_check("LOS commit after the load", want, targets);

    // LOS factors raised past LOC ones, LOC sessions untouched
    next = tables;
    next.factor[LAUNCH_LOS][TOGGLE_HALF]  = 4'd9;
    next.factor[LAUNCH_LOS][TOGGLE_QUART] = 4'd1;
    commit(next);
    check_repriced("second LOS commit after the load");
    want = '{14, 9, 1, 3, 8, 3};
    los_check("second LOS commit after the load", want, targets);

    // A cut to 300 throttles the newest sessions to their loaded divider-16
    // prices, and the full budget raises them back
    pwr_request(1);
    tick(500);
    if (n_throttle == 0) begin
      fail("cut to 300 throttled no session");
    end
    pwr_request(0);
    tick(4000);
    los_check("after the cut", want, targets);
  endtask

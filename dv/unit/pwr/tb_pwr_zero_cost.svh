// =============================================================================
// tb_pwr_zero_cost.svh
// Sessions admitted at a start cost of 0
// =============================================================================

  // ===========================================================================
  // Commit model
  // ===========================================================================

  // Throttles and pauses that TOK-29 asks of a commit of t, from the model's
  // sessions repriced under t and the budget of the acknowledged level
  task automatic commit_solve(input lhs_tables_t t, output bit throttle[NUM_PART],
                              output bit pause[NUM_PART]);
    int now_price[NUM_PART];
    int low_price[NUM_PART];
    int budget;
    budget = budget_of(t, acked_level);
    for (int p = 0; p < NUM_PART; p++) begin
      now_price[p] = 0;
      low_price[p] = 0;
      if (commit_repriced(p)) begin
        now_price[p] = table_price(t, p, cov_div[p]);
        low_price[p] = started[p] ? table_price(t, p, DIV_MAX) : now_price[p];
      end
    end
    for (int s = 0; s < NUM_PART; s++) begin
      int keep_sum;
      int low_sum;
      keep_sum = 0;
      low_sum  = 0;
      for (int j = 0; j < NUM_PART; j++) begin
        if (live[j] && order[j] <= order[s]) begin
          keep_sum += now_price[j];
          low_sum  += low_price[j];
        end else begin
          keep_sum += low_price[j];
        end
      end
      throttle[s] = live[s] && keep_sum > budget;
      pause[s]    = live[s] && low_sum > budget;
    end
  endtask

  // Messages of a commit that does not fit, checked against the model. The
  // shadow tables are written well before COMMIT_PENDING rises, so the first
  // solve already sees the shadow prices.
  task automatic commit_checked(lhs_tables_t next, string name, bit want_pause);
    bit throttle[NUM_PART];
    bit pause[NUM_PART];
    bit want_throttle[NUM_PART];
    bit want_pause_of[NUM_PART];
    int throttles_before[NUM_PART];
    int pauses_before[NUM_PART];
    int commits;
    int expected_throttles;
    int expected_pauses;
    int kept;

    shadow <= next;
    tick(100);
    commit_solve(next, throttle, pause);
    throttles_before   = n_part_throttle;
    pauses_before      = n_part_pause;
    commits            = n_commit;
    expected_throttles = 0;
    expected_pauses    = 0;
    kept               = 0;
    for (int p = 0; p < NUM_PART; p++) begin
      want_pause_of[p] = live[p] && started[p] && pause[p];
      want_throttle[p] = live[p] && started[p] && !pause[p] && throttle[p] &&
                         cov_div[p] != DIV_MAX;
      expected_pauses += int'(want_pause_of[p]);
      expected_throttles += int'(want_throttle[p]);
      kept += int'(live[p] && !want_pause_of[p] && !want_throttle[p] && cov_div[p] != DIV_MAX);
    end
    if (expected_throttles == 0 || (want_pause != (expected_pauses != 0)) ||
        (!want_pause && kept == 0)) begin
      fail($sformatf("%s set up wrongly: %0d throttles, %0d pauses, %0d kept", name,
                     expected_throttles, expected_pauses, kept));
    end

    commit(next);
    if (n_commit != commits + 1) begin
      fail($sformatf("%s not applied", name));
    end
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int throttles = n_part_throttle[p] - throttles_before[p];
      automatic int pauses = n_part_pause[p] - pauses_before[p];
      if (pauses != int'(want_pause_of[p]) ||
          (!want_pause_of[p] && throttles != int'(want_throttle[p]))) begin
        fail($sformatf("%s: partition %0d got %0d throttles and %0d pauses, model %0d and %0d",
                       name, p, throttles, pauses, want_throttle[p], want_pause_of[p]));
      end
    end
    check_repriced(name);
  endtask

  // Holdings after a commit: the repriced price or nothing, within the budget
  task automatic check_repriced(string name);
    int total;
    tick(2);
    total = 0;
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int want = commit_repriced(p) ? sess_price(p, cov_div[p]) : 0;
      total += int'(held[p]);
      if (live[p] && int'(held[p]) != want) begin
        fail($sformatf("%s: partition %0d holds %0d at divider %0d, model %0d", name, p, held[p],
                       cov_div[p], want));
      end
    end
    if (total > budget_of(tables, acked_level)) begin
      fail($sformatf("%s: held total %0d above the budget %0d", name, total,
                     budget_of(tables, acked_level)));
    end
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================

  // Four commands cost nothing to start: partition 0 has a BASE_COST of 0,
  // partitions 1 and 3 run in modes whose MODE_FACTOR is 0 beside a plain
  // factor of 0, and partition 2 is a memory command with a MEM_BASE_COST of
  // 0. Partitions 0 to 2 start and raise at no cost, partition 3 is held
  // before its start grant. A commit then prices all four, and two further
  // commits lower the budget so that the repriced total no longer fits, one
  // far enough to need pauses.
  task automatic run_zero_cost();
    int parts[4];
    int modes[4];
    int targets[4];
    bit kinds[4];
    lhs_tables_t priced;
    lhs_tables_t next;

    parts   = '{0, 1, 2, 3};
    modes   = '{TOGGLE_HALF, TOGGLE_EIGHT, TOGGLE_PLAIN, TOGGLE_QUART};
    targets = '{4, 8, 6, 16};
    kinds   = '{1'b0, 1'b0, 1'b1, 1'b0};

    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p]  = 10'd60;
      tables.mbase[p] = 10'd30;
    end
    tables.base[0]               = 10'd0;
    tables.base[1]               = 10'd50;
    tables.mbase[2]              = 10'd0;
    tables.base[3]               = 10'd24;
    tables.factor[LAUNCH_LOC][TOGGLE_PLAIN]  = 4'd0;
    tables.factor[LAUNCH_LOC][TOGGLE_HALF]   = 4'd8;
    tables.factor[LAUNCH_LOC][TOGGLE_QUART]  = 4'd0;
    tables.factor[LAUNCH_LOC][TOGGLE_EIGHT]  = 4'd0;
    tables.level_budget          = '{default: 10'd1023};
    tables.cap                   = 10'd1023;
    tables.ramp_step             = 10'd1023;
    shadow                       = tables;
    run_min                      = 200000;
    run_max                      = 200000;
    reset_dut();

    // Admission at no cost
    for (int i = 0; i < 4; i++) begin
      automatic int p = parts[i];
      forced_part   = p;
      forced_kind   = kinds[i];
      forced_mode   = modes[i];
      forced_target = targets[i];
      wait_live(p);
      forced_part = -1;
      if (i == 3) begin
        iso_at[p] = 32'h7fff_ffff;
      end
      if (start_cost(tables, p, modes[i], kinds[i]) != 0) begin
        fail($sformatf("partition %0d set up with a start cost of %0d", p,
                       start_cost(tables, p, modes[i], kinds[i])));
      end
      tick(20);
    end
    forced_kind = 1'b0;
    tick(2000);
    for (int i = 0; i < 4; i++) begin
      automatic int p = parts[i];
      automatic int want_div = (i == 3) ? DIV_MAX : targets[i];
      if (held[p] != '0 || eng_div[p] != want_div || started[p] != (i != 3)) begin
        fail($sformatf("partition %0d started %0d at divider %0d holding %0d before the commit",
                       p, started[p], eng_div[p], held[p]));
      end
    end

    // Commit that prices every session
    priced                      = tables;
    priced.base[0]              = 10'd40;
    priced.mbase[2]             = 10'd30;
    priced.factor[LAUNCH_LOC][TOGGLE_PLAIN] = 4'd8;
    priced.factor[LAUNCH_LOC][TOGGLE_QUART] = 4'd4;
    priced.factor[LAUNCH_LOC][TOGGLE_EIGHT] = 4'd4;
    commit(priced);
    check_repriced("pricing commit");
    for (int i = 0; i < 4; i++) begin
      if (held[parts[i]] == '0) begin
        fail($sformatf("partition %0d holds nothing after the pricing commit", parts[i]));
      end
    end

    // The held session starts at its new price
    iso_at[3] = cycle + 5;
    tick(2000);
    if (!started[3] || int'(held[3]) != sess_price(3, DIV_MAX)) begin
      fail($sformatf("partition 3 started %0d holding %0d, model %0d", started[3], held[3],
                     sess_price(3, DIV_MAX)));
    end

    // A lower budget and a dearer memory session throttle the two newer
    // running sessions and keep the oldest
    next = tables;
    next.mbase[2] = 10'd40;
    next.level_budget[0] = 10'd245;
    commit_checked(next, "throttling commit", 1'b0);
    tick(2000);

    // A budget below the divider-16 prices of the older sessions pauses
    next = tables;
    next.base[0] = 10'd36;
    next.level_budget[0] = 10'd60;
    commit_checked(next, "pausing commit", 1'b1);
    tick(500);
  endtask

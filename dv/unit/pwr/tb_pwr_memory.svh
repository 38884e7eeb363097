// =============================================================================
// tb_pwr_memory.svh
// Memory sessions priced from their memory base costs
// =============================================================================

  // ===========================================================================
  // Scenario
  // ===========================================================================

  // The factor table is set so that a memory session priced with a logic
  // factor, or with the flush factor of TOK-2, would hold a different amount.
  // Six memory sessions run alone from divider 16 to 4, so their price at
  // every divider is checked at its raise. Two memory sessions and a logic
  // session are then repriced by a commit of new memory base costs, throttled
  // by one cut and paused by another, and raise again once the budget returns.
  task automatic run_memory();
    int mbases[6];
    int parts[6];
    int start;
    mbases = '{1, 17, 63, 100, 200, 255};
    parts  = '{0, 5, 9, 13, 17, 22};
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p]  = 10'd500;
      tables.mbase[p] = 10'd30;
    end
    for (int i = 0; i < 6; i++) begin
      tables.mbase[parts[i]] = BASE_W'(mbases[i]);
    end
    tables.factor          = both_rows('{4'd15, 4'd12, 4'd3, 4'd2});
    tables.level_budget    = '{default: 10'd1023};
    tables.level_budget[1] = 10'd300;
    tables.level_budget[2] = 10'd30;
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 200000;
    run_max                = 200000;
    reset_dut();

    // Every divider, one session at a time
    for (int i = 0; i < 6; i++) begin
      automatic int p = parts[i];
      forced_part   = p;
      forced_kind   = 1'b1;
      forced_mode   = i % NUM_MODES;
      forced_target = DIV_MIN;
      wait_live(p);
      forced_part = -1;
      if (int'(held[p]) != mbases[i]) begin
        fail($sformatf("memory session %0d admitted holding %0d, start cost %0d", p, held[p],
                       mbases[i]));
      end
      start = cycle;
      while (eng_div[p] != DIV_MIN && cycle - start < 5000) begin
        tick();
      end
      tick(20);
      if (eng_div[p] != DIV_MIN || int'(held[p]) != mem_price(mbases[i], DIV_MIN)) begin
        fail($sformatf("memory session %0d at divider %0d holding %0d, model divider 4 holding %0d",
                       p, eng_div[p], held[p], mem_price(mbases[i], DIV_MIN)));
      end
      end_at[p] = cycle;
      while (live[p]) begin
        tick();
      end
    end
    for (int d = DIV_MIN; d < DIV_MAX; d++) begin
      if (mem_raises[d] < 6) begin
        fail($sformatf("%0d memory raises to divider %0d checked, expected 6", mem_raises[d], d));
      end
    end

    // Two memory sessions at divider 8 beside a logic session at 16
    for (int i = 0; i < 3; i++) begin
      forced_part   = (i == 2) ? 1 : parts[2 + i];
      forced_kind   = (i != 2);
      forced_mode   = (i == 2) ? TOGGLE_PLAIN : TOGGLE_EIGHT;
      forced_target = (i == 2) ? DIV_MAX : 8;
      wait_live(forced_part);
      forced_part = -1;
      tick(20);
    end
    forced_kind = 1'b0;
    tick(2000);
    if (eng_div[9] != 8 || eng_div[13] != 8 || int'(held[9]) != mem_price(63, 8) ||
        int'(held[13]) != mem_price(100, 8)) begin
      fail($sformatf("memory sessions at dividers %0d and %0d holding %0d and %0d", eng_div[9],
                     eng_div[13], held[9], held[13]));
    end

    // Commit of new memory base costs, with the logic table changed as well
    begin
      automatic lhs_tables_t next = tables;
      automatic int          commits = n_commit;
      next.mbase[9]             = 10'd150;
      next.mbase[13]            = 10'd20;
      next.base[1]              = 10'd400;
      next.factor[LAUNCH_LOC][TOGGLE_EIGHT] = 4'd1;
      commit(next);
      tick(2);
      if (n_commit != commits + 1 || int'(held[9]) != mem_price(150, 8) ||
          int'(held[13]) != mem_price(20, 8)) begin
        fail($sformatf("memory sessions hold %0d and %0d after the commit, model %0d and %0d",
                       held[9], held[13], mem_price(150, 8), mem_price(20, 8)));
      end
    end

    // A cut to 300 throttles, a cut to 30 pauses, and the full budget returns
    pwr_request(1);
    if (n_throttle == 0 || n_pause != 0) begin
      fail($sformatf("cut to 300: %0d throttles and %0d pauses", n_throttle, n_pause));
    end
    tick(200);
    pwr_request(2);
    if (!eng_paused[9] && !eng_paused[13]) begin
      fail("cut to 30 paused no memory session");
    end
    tick(200);
    pwr_request(0);
    tick(3000);
    if (eng_paused[9] || eng_paused[13] || eng_div[9] != 8 || eng_div[13] != 8) begin
      fail($sformatf("memory sessions paused %0d %0d at dividers %0d %0d after the cuts",
                     eng_paused[9], eng_paused[13], eng_div[9], eng_div[13]));
    end
  endtask

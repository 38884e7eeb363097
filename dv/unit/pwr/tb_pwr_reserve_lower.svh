// =============================================================================
// tb_pwr_reserve_lower.svh
// Commits and cuts that lower the budget under a reservation
// =============================================================================

  // ===========================================================================
  // Scenario
  // ===========================================================================

  int n_commit_reserved;
  int n_cut_reserved;
  bit cut_seen_q;

  always @(posedge clk) begin
    if (rst_n && status.reserve_active) begin
      n_commit_reserved += int'(commit_apply);
      n_cut_reserved    += int'(status.cut_active && !cut_seen_q);
    end
    cut_seen_q <= rst_n && status.cut_active;
  end

  // Waits until the reserved cost fits beside the holdings under the budget
  // in force, which the reservation's throttles must reach
  task automatic wait_reserve_fits(int cost, string when);
    int start = cycle;
    while (hold_sum + cost > int'(budget_in_force)) begin
      tick();
      if (cycle - start > 5000) begin
        fail($sformatf("%s: reservation of %0d never fits", when, cost));
        break;
      end
    end
  endtask

  // Three sessions run at divider 4 and hold 3 x 240 tokens of 1,023. A
  // command that reserves 700 throttles all three to divider 16 (TOK-27).
  // Under that reservation the budget is lowered in five ways: a commit to
  // a cap below the reserved cost, a commit to a cap that still leaves room
  // for it, a cut to a level below it, a cut to a level above it, and a cut
  // that pauses. Each starts 0 to 6 cycles after the reservation took
  // effect. A reservation whose cost exceeds the budget in force must stop
  // and throttle nothing (TOK-14), and one that still fits must go on
  // solving against the lower budget.
  task automatic run_reserve_lower();
    localparam int Cost = 700;
    int parts[3];

    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p] = 10'd60;
    end
    tables.factor          = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget    = '{default: 10'd1023};
    tables.level_budget[1] = 10'd600;
    tables.level_budget[2] = 10'd900;
    tables.level_budget[3] = 10'd100;
    tables.cap             = 10'd1023;
    tables.ramp_step       = 10'd1023;
    shadow                 = tables;
    run_min                = 400000;
    run_max                = 400000;
    parts                  = '{3, 11, 20};
    reset_dut();
    foreach (parts[i]) begin
      forced_part   = parts[i];
      forced_mode   = TOGGLE_PLAIN;
      forced_target = 4;
      wait_live(parts[i]);
      forced_part = -1;
      tick(50);
    end

    for (int variant = 0; variant < 5; variant++) begin
      for (int delay = 0; delay <= 6; delay++) begin
        automatic lhs_tables_t next = tables;
        automatic int          pauses = n_pause;
        automatic string       when = $sformatf("variant %0d delay %0d", variant, delay);

        // Back to full speed, then reserve
        tick(1500);
        reserve_valid <= 1'b1;
        reserve_cost  <= COST_W'(Cost);
        while (status.reserve_active !== 1'b1) begin
          tick();
        end
        tick(delay);

        unique case (variant)
          0, 1: begin
            next.cap = (variant == 0) ? 10'd650 : 10'd900;
            commit(next);
            tick(2);
            if (variant == 0 && status.reserve_active) begin
              fail($sformatf("%s: reservation of %0d stands under a budget of %0d", when, Cost,
                             budget_in_force));
            end
            if (variant == 1) begin
              if (!status.reserve_active) begin
                fail($sformatf("%s: reservation dropped under a budget of %0d", when,
                               budget_in_force));
              end
              wait_reserve_fits(Cost, when);
            end
            next.cap = 10'd1023;
            commit(next);
          end
          2, 3: begin
            pwr_request((variant == 2) ? 1 : 2);
            tick(2);
            if (variant == 2 && status.reserve_active) begin
              fail($sformatf("%s: reservation of %0d stands after a cut to %0d", when, Cost,
                             budget_in_force));
            end
            if (variant == 3) begin
              if (!status.reserve_active) begin
                fail($sformatf("%s: reservation dropped after a cut to %0d", when,
                               budget_in_force));
              end
              wait_reserve_fits(Cost, when);
            end
            pwr_request(0);
          end
          default: begin
            pwr_request(3);
            tick(2);
            if (status.reserve_active) begin
              fail($sformatf("%s: reservation stands after a cut to %0d", when, budget_in_force));
            end
            if (hold_sum > 100) begin
              fail($sformatf("%s: %0d tokens held after a cut to 100", when, hold_sum));
            end
            pwr_request(0);
          end
        endcase

        // The reservation itself never pauses
        if (variant < 4 && n_pause != pauses) begin
          fail($sformatf("%s: a session was paused", when));
        end
        reserve_valid <= 1'b0;
        tick(2);
      end
    end

    tick(3000);
    foreach (parts[i]) begin
      if (!live[parts[i]] || eng_paused[parts[i]]) begin
        fail($sformatf("partition %0d did not run again after the cuts", parts[i]));
      end
    end
    $display("commits under a reservation %0d, cuts under a reservation %0d", n_commit_reserved,
             n_cut_reserved);
    if (n_commit_reserved < 14 || n_cut_reserved < 21) begin
      fail("the budget was not lowered under a live reservation in every case");
    end
  endtask

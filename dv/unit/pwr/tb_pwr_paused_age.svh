// =============================================================================
// tb_pwr_paused_age.svh
// Paused session that returns through its own reservation
// =============================================================================

  // ===========================================================================
  // Scenario
  // ===========================================================================

  // Three sessions run at divider 8 for longer than the wait bound. A cut to
  // 200 pauses the newest and throttles the two older ones, which then raise
  // into the headroom that is left. A rise to 250 still leaves less headroom
  // than the paused session's resume price, so it can come back only through
  // its own reservation (TOK-16), once its pause has lasted WAIT_BOUND cycles.
  // The reservation throttles the older two (TOK-27), and the resume follows.
  task automatic run_paused_age();
    localparam int Bound = 1500;
    int bases[3];
    int parts[3];
    int last;
    int pauses;
    int pause_at;
    int resume_at;
    bit watching;

    tables = '0;
    bases  = '{100, 80, 60};
    parts  = '{2, 17, 9};
    for (int i = 0; i < 3; i++) begin
      tables.base[parts[i]] = BASE_W'(bases[i]);
    end
    tables.factor       = both_rows('{4'd8, 4'd8, 4'd8, 4'd8});
    tables.level_budget = '{default: 10'd1023};
    tables.level_budget[1] = 10'd200;
    tables.level_budget[2] = 10'd250;
    tables.cap          = 10'd1023;
    tables.ramp_step    = 10'd1023;
    shadow              = tables;
    cfg.wait_bound      = 24'(Bound);
    run_min             = 200000;
    run_max             = 200000;
    reset_dut();

    // Admission in order, then a run longer than the wait bound
    for (int i = 0; i < 3; i++) begin
      forced_part   = parts[i];
      forced_mode   = TOGGLE_PLAIN;
      forced_target = 8;
      wait_live(parts[i]);
      forced_part = -1;
      tick(100);
    end
    tick(Bound + 1000);
    last = parts[2];
    for (int i = 0; i < 3; i++) begin
      if (ack_paused[parts[i]] || eng_div[parts[i]] != 8) begin
        fail($sformatf("partition %0d not running at divider 8 before the cut", parts[i]));
      end
    end

    // Cut: the newest pauses, the older two drop to divider 16. The watcher
    // is started here, not as a static process, so that the other scenarios
    // keep their random streams.
    pause_at = -1;
    watching = 1'b1;
    fork
      begin
        while (watching) begin
          @(posedge clk);
          if (rate_req[last] && rate_msg[last].rate.pause) begin
            pause_at = cycle;
          end
        end
      end
    join_none
    pwr_request(1);
    pauses = n_pause;
    if (!eng_paused[last] && !slowing[last]) begin
      fail($sformatf("partition %0d not paused by the cut to 200", last));
    end
    for (int i = 0; i < 2; i++) begin
      if (ack_paused[parts[i]]) begin
        fail($sformatf("partition %0d paused by the cut to 200", parts[i]));
      end
    end

    // Rise once the older two have raised into the headroom
    tick(300);
    watching = 1'b0;
    if (pause_at < 0) begin
      fail($sformatf("no pause message to partition %0d", last));
      return;
    end
    pwr_request(2);
    if (!paused[last]) begin
      fail($sformatf("partition %0d came back %0d cycles after its pause, before the rise",
                     last, cycle - pause_at));
    end
    if (budget_of(tables, 2) - hold_sum >= sess_price(last, DIV_MAX)) begin
      fail($sformatf("headroom %0d after the rise fits the resume price %0d",
                     budget_of(tables, 2) - hold_sum, sess_price(last, DIV_MAX)));
    end

    // The resume comes through the reservation, after the wait bound
    resume_at = -1;
    while (cycle - pause_at < Bound + 4000) begin
      @(posedge clk);
      if (!paused[last]) begin
        resume_at = cycle;
        break;
      end
    end
    if (resume_at < 0) begin
      fail($sformatf("partition %0d not resumed %0d cycles after its pause", last,
                     cycle - pause_at));
    end else begin
      $display("partition %0d paused at cycle %0d, resumed %0d cycles later", last,
               pause_at, resume_at - pause_at);
      if (resume_at - pause_at < Bound) begin
        fail($sformatf("partition %0d resumed %0d cycles after its pause, wait bound %0d", last,
                       resume_at - pause_at, Bound));
      end
    end
    if (n_pause != pauses) begin
      fail("a session was paused after the cut");
    end
    tick(500);
  endtask

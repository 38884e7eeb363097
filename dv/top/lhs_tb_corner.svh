// =============================================================================
// lhs_tb_corner.svh
// Top-level tests of corner cases
// =============================================================================

class lhs_test_corner extends lhs_test_base;

  localparam int unsigned SEG_W = 224;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    // Level 0 lies below every plain session's price at divider 16
    env.level_budget[0] = 10;
    setup();
    case (name)
      "all_masked":    run_all_masked();
      "pause_launch":  run_pause_launch();
      "cut_oldest":    run_cut_oldest();
      "pause_random":  run_pause_random();
      "toggle_rate":   run_toggle_rate();
      "openocd":       run_openocd();
      "tap_error":     run_tap_error();
      "debug_prpg":    run_debug_prpg();
      default:         run_reset_pwr_req();
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // TAP-12, TAP-13: opens SIB p alone and captures its engine's segment
  task read_segment(int unsigned p, output logic [SEG_W-1:0] seg, output bit sib_open);
    logic [255:0] din;
    logic [255:0] dout;
    bit           en_ok;
    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_SIB), dout, en_ok);
    din    = '0;
    din[p] = 1'b1;
    env.tap.shift(1'b0, NUM_PART, din, dout, en_ok);
    repeat (8) env.tap.tms_step(1'b0);
    din          = '0;
    din[p + SEG_W] = 1'b1;
    env.tap.shift(1'b0, NUM_PART + SEG_W, din, dout, en_ok);
    seg      = dout[p +: SEG_W];
    sib_open = dout[p + SEG_W] === 1'b1;
    env.tap.tlr();
  endtask

  // Waits for the next load start (scan enable rising) at partition p
  task wait_load_start(int unsigned p, lhs_session s);
    while (env.parts[p].vif.scan_en === 1'b1 && !s.ended) begin
      @(posedge env.parts[p].vif.clk_i);
    end
    while (env.parts[p].vif.scan_en !== 1'b1 && !s.ended) begin
      @(posedge env.parts[p].vif.clk_i);
    end

    // The partition model must have taken this edge, which under Verilator
    // it does from the testbench module and not from a thread of its own
    #1;
  endtask

  task wait_shifts(int unsigned p, int unsigned n);
    int unsigned start = env.parts[p].shifts[0];
    int unsigned waited = 0;
    while (env.parts[p].shifts[0] < start + n && waited < 400000) begin
      @(posedge env.sys.clk_i);
      waited++;
    end
    tb_check(env.parts[p].shifts[0] >= start + n, $sformatf("partition %0d never shifted", p));
  endtask

  function int unsigned pauses_of(int unsigned p);
    lhs_part_model pm = env.parts[p];
    return pm.pause_flush + pm.pause_first_load + pm.pause_overlap + pm.pause_final_unload
           + pm.pause_before_launch + pm.pause_between_pairs + pm.pause_window_tail;
  endfunction

  // ===========================================================================
  // All-masked patterns
  // ===========================================================================

  // DP-12, DP-13, DP-17: a pattern whose mask blocks every chain still clocks
  // the MISR, with zero input. Masks come from the memory (with X sources
  // under them), from the mask PRPG with an all-ones MASK_SEED, and from
  // all-ones reseeded mask seeds. A fourth session masks every pattern.
  task run_all_masked();
    lhs_session  s[4];
    int unsigned want[4];

    tb_check(&lhs_dp_state::mask_expand('1), "DP-13: the expansion of an all-ones mask state is not all ones");

    s[0] = plain_session(3, tb_range(3, 20), 10, tb_range(DIV_MIN, DIV_MAX), capture_order_e'(tb_range(0, 3)));
    s[0].mask_mode  = MASK_MEMORY;
    s[0].mask_count = 7'd4;
    s[0].x_enable   = 1'b1;
    s[0].size_arrays();
    s[0].masks[1] = '1;
    s[0].masks[3] = '1;
    want[0] = 5;

    s[1] = plain_session(4, tb_range(3, 20), 6, tb_range(DIV_MIN, DIV_MAX), CAPTURE_FULL_HALF);
    s[1].mask_mode = MASK_PRPG;
    s[1].mask_seed = '1;
    s[1].size_arrays();
    want[1] = 1;

    s[2] = plain_session(5, tb_range(3, 20), 6, tb_range(DIV_MIN, DIV_MAX), CAPTURE_HALF_FULL);
    s[2].mask_mode = MASK_PRPG;
    s[2].reseed    = 1'b1;
    s[2].size_arrays();
    s[2].seeds[2 * 2 + 1] = '1;
    s[2].seeds[2 * 5 + 1] = '1;
    want[2] = 2;

    s[3] = plain_session(6, tb_range(3, 20), 5, tb_range(DIV_MIN, DIV_MAX), CAPTURE_FULL);
    s[3].mask_mode  = MASK_MEMORY;
    s[3].mask_count = 7'd1;
    s[3].window_exp = 5'd1;
    s[3].size_arrays();
    s[3].masks[0] = '1;
    want[3] = 5;

    foreach (s[i]) begin
      env.prepare(s[i]);
      tb_info($sformatf("session %0d: %0d of %0d unloads masked in every chain", s[i].id,
                        s[i].exp_masked_unloads, s[i].pattern_count));
      tb_check(s[i].exp_masked_unloads == want[i],
               $sformatf("test set-up: session %0d has %0d all-masked unloads, %0d intended", s[i].id,
                         s[i].exp_masked_unloads, want[i]));
      env.launch_prepared(s[i]);
    end
    env.wait_records(3000000);
    tb_check(s[3].exp_signature == '0, "model: a session masked in every unload has a nonzero signature");
  endtask

  // ===========================================================================
  // Pause on the launch pulse
  // ===========================================================================

  // PAR-19, PAR-20: a pause that reaches the engine on the launch pulse of
  // a pair is taken after the capture pulse. The session has short loads at
  // divider 16 and FULL_HALF windows, so a pause taken at the capture pulse
  // of the full-rate pair stretches the gap between the two pairs. Each cut
  // is timed from the start of a load, and the delay is steered by where
  // the pause landed against the window that closes the load: before its
  // launch pulse means too early, after the full-rate pair too late. A pause
  // that arrives on the launch pulse lands like one that arrives on the
  // capture pulse.
  task run_pause_launch();
    lhs_session    s;
    lhs_part_model pm;
    int            delay;
    int unsigned   hits;
    int unsigned   early;
    int unsigned   late;
    int unsigned   cuts;
    int unsigned   p;

    p = 5;
    env.sb.strict_timing = 1'b0;
    s = plain_session(p, 3, 64, DIV_MAX, CAPTURE_FULL_HALF);
    s.pattern_count = 400;
    s.dead_before = 3'd5;
    s.dead_after  = 3'd2;
    s.window_exp  = 5'd4;
    env.launch(s);
    pm = env.parts[p];
    wait_shifts(p, 20);

    // Load of 3 x 16 cycles and 5 dead cycles, less a guess of the latency
    delay = 3 * 16 + 5 - 30;
    hits  = 0;
    early = 0;
    late  = 0;
    cuts  = 0;
    while (cuts < 60 && !s.ended) begin
      int unsigned total;
      int unsigned target;
      int unsigned waited;
      wait_load_start(p, s);
      if (s.ended) begin
        break;
      end
      total  = pauses_of(p);
      target = pm.pulse_log.size();
      repeat (delay) @(posedge pm.vif.clk_i);
      env.pwr.request(0);
      repeat (tb_range(40, 200)) @(posedge env.sys.clk_i);
      env.pwr.request(NUM_LEVELS - 1);
      cuts++;
      waited = 0;
      while (pauses_of(p) == total && waited < 5000 && !s.ended) begin
        @(posedge env.sys.clk_i);
        waited++;
      end
      if (pauses_of(p) == total) begin
        continue;
      end
      if (pm.last_pause_window < target
          || (pm.last_pause_window == target && pm.last_pause_kind == PAUSE_BEFORE_LAUNCH)) begin
        early++;
        delay++;
      end else if (pm.last_pause_window == target && pm.last_pause_kind == PAUSE_BETWEEN_PAIRS) begin
        hits++;
        delay += (hits % 2) ? 1 : -1;
      end else begin
        late++;
        delay--;
      end
      if (delay < 0) begin
        delay = 0;
      end
    end
    tb_info($sformatf("pause_launch: %0d cuts, %0d paused between the pairs, %0d earlier, %0d later",
                      cuts, hits, early, late));
    tb_check(cuts >= 20, $sformatf("PAR-20: only %0d cuts before the session ended", cuts));
    tb_check(hits > 0, "PAR-19: no pause was taken after the capture pulse of the first pair");
    tb_check(early > 0 && late > 0, "PAR-19: the cuts never landed on both sides of the first pair");
    env.wait_records(3000000);
  endtask

  // ===========================================================================
  // Cut below the oldest session's slowest cost
  // ===========================================================================

  // TOK-7, TOK-17, TOK-25: the budget falls below the divider-16 price of
  // the oldest session. Every session is paused, the acknowledge waits until
  // HELD_TOTAL fits, the oldest stays paused while a younger session that
  // fits resumes, and all of them pass once the budget returns.
  task run_cut_oldest();
    lhs_session    s[4];
    int unsigned   parts[4] = '{1, 4, 7, 10};
    int unsigned   bases[4] = '{60, 20, 25, 30};
    int unsigned   cut_budget;
    int unsigned   pauses[4];
    longint unsigned idle_at_ack[4];
    longint unsigned active_at_ack[4];
    int unsigned   over_before;
    int unsigned   reads_after;
    bit            acked;
    longint unsigned oldest_active;
    int unsigned   younger_resumed;

    cut_budget = 40;
    env.level_budget[0] = cut_budget;
    foreach (parts[i]) begin
      env.base[parts[i]] = bases[i];
    end
    env.program_all();
    env.sb.strict_timing = 1'b0;

    foreach (s[i]) begin
      s[i] = plain_session(parts[i], 40, 40, 6, capture_order_e'(i));
      env.launch(s[i]);
      wait_shifts(parts[i], 30);
      pauses[i] = pauses_of(parts[i]);
    end
    tb_check(env.session_cost(s[0], DIV_MAX) > cut_budget,
             "test set-up: the oldest session fits the cut budget at divider 16");

    // Cut, with HELD_TOTAL polled until the acknowledge
    acked       = 1'b0;
    over_before = 0;
    reads_after = 0;
    fork
      env.pwr.request(0);
      begin
        while (env.pwr.vif.ack !== 1'b1) begin
          @(posedge env.sys.clk_i);
        end
        foreach (s[i]) begin
          idle_at_ack[i]   = env.parts[parts[i]].cycle - env.parts[parts[i]].last_active;
          active_at_ack[i] = env.parts[parts[i]].last_active;
        end
        acked = 1'b1;
      end
      begin
        while (reads_after < 4) begin
          int unsigned held;
          bit          ack_before = acked;
          env.read_held_total(held);
          if (ack_before) begin
            reads_after++;
            tb_check(held <= cut_budget,
                     $sformatf("TOK-7: HELD_TOTAL %0d after the acknowledge of a cut to %0d", held, cut_budget));
          end else if (held > cut_budget) begin
            over_before++;
          end
        end
      end
    join
    tb_check(over_before > 0, "TOK-7: HELD_TOTAL never read above the cut budget before the acknowledge");
    foreach (s[i]) begin
      tb_check(idle_at_ack[i] >= 2,
               $sformatf("TOK-25: partition %0d shifted %0d cycles before the acknowledge of the cut",
                         parts[i], idle_at_ack[i]));
    end

    // Low budget held: the oldest stays paused and holds nothing, a younger
    // session that fits resumes
    oldest_active = active_at_ack[0];
    for (int k = 0; k < 6; k++) begin
      logic [31:0] st;
      logic [31:0] tokens;
      repeat (600) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(parts[0] * 4), st);
      env.apb.rd(lhs_env::R_PART_TOKENS + 12'(parts[0] * 4), tokens);
      tb_check(st[13] === 1'b1 && tokens[12:0] == 0,
               $sformatf("TOK-25: oldest session PAUSED %b with %0d tokens under a budget below its price",
                         st[13], tokens[12:0]));
    end
    tb_check(env.parts[parts[0]].last_active == oldest_active,
             "TOK-25: the oldest session shifted under a budget below its price");
    younger_resumed = 0;
    for (int i = 1; i < 4; i++) begin
      if (env.parts[parts[i]].last_active != active_at_ack[i]) begin
        younger_resumed++;
      end
    end
    tb_info($sformatf("cut_oldest: %0d younger sessions running under the cut budget", younger_resumed));
    tb_check(younger_resumed > 0, "TOK-17: no younger session that fits resumed while the oldest waits");

    env.pwr.request(NUM_LEVELS - 1);
    env.wait_records(3000000);
    foreach (s[i]) begin
      tb_check(pauses_of(parts[i]) > pauses[i],
               $sformatf("TOK-25: no pause of partition %0d seen at its ports", parts[i]));
    end
  endtask

  // ===========================================================================
  // Pauses at random points under random traffic
  // ===========================================================================

  // PAR-20, invariant on signatures: repeated cuts pause sessions at random
  // shift cycles. Pauses are counted by where they landed at the ports, and
  // every record and signature is checked against the model. Windows are
  // short next to loads, so some cuts are aimed at the end of a load of a
  // running partition, with a random offset around the cut latency.
  task aim_at_window();
    int unsigned   live[$];
    lhs_part_model pm;
    int unsigned   waited;
    for (int p = 0; p < NUM_PART; p++) begin
      if (env.parts[p].cur_sess != null && env.parts[p].vif.scan_en === 1'b1) begin
        live.push_back(p);
      end
    end
    if (live.size() == 0) begin
      return;
    end
    pm     = env.parts[live[tb_range(0, live.size() - 1)]];
    waited = 0;
    while (pm.vif.scan_en === 1'b1 && waited < 4000) begin
      @(posedge pm.vif.clk_i);
      waited++;
    end
    while (pm.vif.scan_en !== 1'b1 && waited < 4000) begin
      @(posedge pm.vif.clk_i);
      waited++;
    end
    if (pm.cur_sess != null) begin
      int lead = int'(pm.cur_sess.chain_len) * int'(pm.shift_period) - int'(tb_range(0, 30));
      repeat ((lead > 0) ? lead : 0) @(posedge pm.vif.clk_i);
    end
  endtask

  task run_pause_random();
    bit          cutting;
    bit          cuts_done;
    int unsigned first_load;
    int unsigned overlap;
    int unsigned final_unload;
    int unsigned flush;
    int unsigned window;
    int unsigned cuts;

    env.sb.strict_timing = 1'b0;
    env.axi.lat_max      = 40;
    cutting   = 1'b1;
    cuts_done = 1'b0;
    cuts      = 0;
    fork
      begin
        while (cutting) begin
          repeat (tb_range(20, 300)) @(posedge env.sys.clk_i);
          if (!cutting) begin
            break;
          end
          if (tb_chance(40)) begin
            aim_at_window();
            env.pwr.request(0);
          end else begin
            env.pwr.request(LEVEL_W'(tb_chance(70) ? 0 : tb_range(1, 2)));
          end
          repeat (tb_range(10, 200)) @(posedge env.sys.clk_i);
          env.pwr.request(NUM_LEVELS - 1);
          cuts++;
        end
        cuts_done = 1'b1;
      end
    join_none
    for (int round = 0; round < 16; round++) begin
      for (int i = 0; i < 8; i++) begin
        lhs_session s = new();
        int unsigned p = (round % 3) * 8 + i;
        s.max_len      = 12;
        s.max_patterns = 3;
        if (!s.randomize() with { part == p; reseed == 0; chain_len >= 4; }) begin
          tb_error("session randomization failed");
        end
        env.launch(s);
        repeat (tb_range(0, 200)) @(posedge env.sys.clk_i);
      end
      env.wait_records(3000000);
    end
    cutting = 1'b0;
    wait (cuts_done);

    first_load   = 0;
    overlap      = 0;
    final_unload = 0;
    flush        = 0;
    window       = 0;
    for (int p = 0; p < NUM_PART; p++) begin
      lhs_part_model pm = env.parts[p];
      first_load   += pm.pause_first_load;
      overlap      += pm.pause_overlap;
      final_unload += pm.pause_final_unload;
      flush        += pm.pause_flush;
      window       += pm.pause_before_launch + pm.pause_between_pairs + pm.pause_window_tail;
    end
    tb_info($sformatf({"pause_random: %0d cuts, pauses in the first load %0d, in overlapped load and ",
                       "unload %0d, in the final unload %0d, in capture windows %0d, in the flush %0d"},
                      cuts, first_load, overlap, final_unload, window, flush));
    tb_check(first_load > 0, "PAR-20: no pause landed in the first load of a session");
    tb_check(final_unload > 0, "PAR-20: no pause landed in the final unload of a session");
    tb_check(window > 0, "PAR-20: no pause landed in a capture window");
  endtask

  // ===========================================================================
  // Toggle rate at the partition ports
  // ===========================================================================

  // Low-toggle target and DP-7: chain-input toggles counted at the ports
  // over whole sessions, in every mode, with and without reseeding. The
  // count must equal the model's, and weight 1/4 must stay at or below 25%.
  task run_toggle_rate();
    lhs_session  s[8];
    string       names[NUM_MODES] = '{"plain", "1/2", "1/4", "1/8"};
    for (int i = 0; i < 8; i++) begin
      int unsigned p = 8 + i;
      s[i] = plain_session(p, 64, 8, tb_range(DIV_MIN, DIV_MAX), capture_order_e'(tb_range(0, 3)));
      s[i].mode   = toggle_mode_e'(i % NUM_MODES);
      s[i].reseed = (i >= NUM_MODES);
      s[i].size_arrays();
      env.parts[p].toggle_bits  = 0;
      env.parts[p].toggle_total = 0;
      env.launch(s[i]);
    end
    env.wait_records(3000000);
    foreach (s[i]) begin
      lhs_part_model   pm = env.parts[s[i].part];
      longint unsigned want_total = (longint'(s[i].pattern_count + 1) * s[i].chain_len - 1) * NUM_CHAINS;
      real             rate = real'(pm.toggle_bits) / real'(pm.toggle_total);
      tb_info($sformatf("toggle rate, mode %s, reseed %0d: %0.2f%% (%0d of %0d bits)", names[s[i].mode],
                        s[i].reseed, 100.0 * rate, pm.toggle_bits, pm.toggle_total));
      tb_check(pm.toggle_total == want_total,
               $sformatf("DP-5: %0d chain-input bits shifted at partition %0d, %0d expected", pm.toggle_total,
                         s[i].part, want_total));
      tb_check(pm.toggle_bits == s[i].exp_toggles,
               $sformatf("DP-7: %0d chain-input toggles at partition %0d, model %0d", pm.toggle_bits,
                         s[i].part, s[i].exp_toggles));
      if (s[i].mode == TOGGLE_QUART) begin
        tb_check(rate <= 0.25,
                 $sformatf("target: toggle rate %0.4f at weight 1/4 (reseed %0d) above 25%%", rate, s[i].reseed));
      end
    end
  endtask

  // ===========================================================================
  // OpenOCD over remote bitbang
  // ===========================================================================

  localparam logic [31:0] OCD_CGROUP = 32'h0053_A5C3;

  // OpenOCD checks the IDCODE, writes CGROUP[0] and reads it back through
  // REG_ACCESS, then opens SIB 0 and reads engine 0's debug segment after a
  // session. The captured values are echoed into its log.
  task write_openocd_script(int port);
    int fd;
    fd = $fopen("openocd_top.cfg", "w");
    $fdisplay(fd, "adapter driver remote_bitbang");
    $fdisplay(fd, "remote_bitbang host 127.0.0.1");
    $fdisplay(fd, "remote_bitbang port %0d", port);
    $fdisplay(fd, "transport select jtag");
    $fdisplay(fd, "adapter speed 1000");
    $fdisplay(fd, "jtag newtap lhs tap -irlen 5 -ircapture 0x01 -irmask 0x03 -expected-id 0x%08h",
              lhs_env::TAP_IDCODE);
    $fdisplay(fd, "init");
    $fdisplay(fd, "irscan lhs.tap 0x%02h", lhs_env::TAP_IR_IDCODE);
    $fdisplay(fd, "echo \"LHS IDCODE [drscan lhs.tap 32 0]\"");
    $fdisplay(fd, "irscan lhs.tap 0x%02h", lhs_env::TAP_IR_REG);
    $fdisplay(fd, "drscan lhs.tap 45 0x%012h", {1'b1, lhs_env::R_CGROUP, OCD_CGROUP});
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "drscan lhs.tap 45 0x%012h", {1'b0, lhs_env::R_CGROUP, 32'h0});
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "echo \"LHS REG [drscan lhs.tap 45 0x%012h]\"", {1'b0, lhs_env::R_ID, 32'h0});
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "irscan lhs.tap 0x%02h", lhs_env::TAP_IR_SIB);
    $fdisplay(fd, "drscan lhs.tap 24 0x000001");
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "echo \"LHS SEG [drscan lhs.tap 32 0 32 0 32 0 32 0 32 0 32 0 32 0 24 0x000001]\"");
    $fdisplay(fd, "irscan lhs.tap 0x%02h", lhs_env::TAP_IR_IDCODE);
    $fdisplay(fd, "shutdown");
    $fclose(fd);
  endtask

  task run_openocd();
    lhs_session   s;
    int           status;
    int           fd;
    string        line;
    logic [31:0]  idcode;
    logic [44:0]  reg_dr;
    logic [31:0]  seg_word[7];
    logic [23:0]  sibs;
    logic [SEG_W-1:0] seg;
    logic [31:0]  v;
    bit           got_id;
    bit           got_reg;
    bit           got_seg;

    s = plain_session(0, 12, 3, 8, CAPTURE_FULL);
    env.launch(s);
    env.wait_records(400000);

    status = $system("command -v openocd > /dev/null 2>&1");
    tb_check(status == 0, "OpenOCD is not on PATH");
    if (status != 0) begin
      return;
    end

    lhs_rbb_link::done     = 1'b0;
    lhs_rbb_link::open_req = 1'b1;
    wait (lhs_rbb_link::listening);
    tb_check(lhs_rbb_link::port > 0, "no loopback port for the remote bitbang server");
    write_openocd_script(lhs_rbb_link::port);
    void'($system("openocd -f openocd_top.cfg > openocd_top.log 2>&1 &"));
    lhs_rbb_link::serve_req = 1'b1;
    wait (lhs_rbb_link::done);
    tb_check(lhs_rbb_link::connected, "OpenOCD did not connect");
    tb_info($sformatf("OpenOCD sent %0d remote bitbang commands", lhs_rbb_link::commands));
    tb_check(lhs_rbb_link::commands >= 100,
             $sformatf("OpenOCD sent only %0d commands", lhs_rbb_link::commands));

    // Values echoed by the debugger
    got_id  = 1'b0;
    got_reg = 1'b0;
    got_seg = 1'b0;
    fd = $fopen("openocd_top.log", "r");
    tb_check(fd != 0, "no OpenOCD log");
    while (fd != 0 && !$feof(fd)) begin
      if ($fgets(line, fd) == 0) begin
        break;
      end
      if ($sscanf(line, "LHS IDCODE %h", idcode) == 1) begin
        got_id = 1'b1;
      end else if ($sscanf(line, "LHS REG %h", reg_dr) == 1) begin
        got_reg = 1'b1;
      end else if ($sscanf(line, "LHS SEG %h %h %h %h %h %h %h %h", seg_word[0], seg_word[1], seg_word[2],
                           seg_word[3], seg_word[4], seg_word[5], seg_word[6], sibs) == 8) begin
        got_seg = 1'b1;
      end
    end
    if (fd != 0) begin
      $fclose(fd);
    end
    tb_check(got_id && got_reg && got_seg,
             $sformatf("OpenOCD log lacks a value: IDCODE %0d, register %0d, segment %0d", got_id, got_reg,
                       got_seg));
    if (got_id) begin
      tb_check(idcode === lhs_env::TAP_IDCODE, $sformatf("TAP-1: IDCODE %08h read by OpenOCD", idcode));
    end
    if (got_reg) begin
      tb_check(reg_dr[32] === 1'b1 && reg_dr[31:0] === (OCD_CGROUP & 32'h00ff_ffff),
               $sformatf("TAP-7, TAP-8: CGROUP[0] read back by OpenOCD as %08h with VALID %b", reg_dr[31:0],
                         reg_dr[32]));
    end
    if (got_seg) begin
      seg = {seg_word[6], seg_word[5], seg_word[4], seg_word[3], seg_word[2], seg_word[1], seg_word[0]};
      tb_check(sibs[0] === 1'b1, "TAP-12: SIB 0 opened by OpenOCD does not capture 1");
      tb_check(seg[175:112] === s.exp_signature,
               $sformatf("TAP-13: MISR %016h in the segment read by OpenOCD, signature %016h", seg[175:112],
                         s.exp_signature));
      tb_check(seg[8] === 1'b0 && seg[3:0] === 4'h0,
               $sformatf("TAP-13: segment read by OpenOCD shows state %0d live %b after the session", seg[3:0],
                         seg[8]));
    end

    // The write went through the TAP, and the lock was released
    env.apb.rd(lhs_env::R_CGROUP, v);
    tb_check(v === (OCD_CGROUP & 32'h00ff_ffff), $sformatf("TAP-7: CGROUP[0] reads %08h over APB", v));
    env.apb.wr(lhs_env::R_CGROUP, 32'h0);
  endtask

  // ===========================================================================
  // TAP register-access error flag
  // ===========================================================================

  // Captured REG_ACCESS bit 34 is ERROR: set with VALID when the last access
  // is one that APB would refuse with PSLVERR, cleared when the next starts.
  // Each capture also starts the next access, so every access after an
  // erroneous one is a normal read.
  task tap_access(bit write, logic [11:0] addr, logic [31:0] data, output logic [44:0] captured);
    logic [255:0] dout;
    bit           en_ok;
    env.tap.shift(1'b0, lhs_env::TAP_REG_DR_W, 256'({write, addr, data}), dout, en_ok);
    captured = dout[44:0];
  endtask

  task check_captured(logic [44:0] c, bit error, string what, logic [31:0] data = '0, bit check_data = 1'b0);
    tb_check(c[32] === 1'b1 && c[33] === 1'b0,
             $sformatf("TAP-8: VALID %b BUSY %b after %s", c[32], c[33], what));
    tb_check(c[34] === error, $sformatf("TAP-8: ERROR %b after %s, expected %b", c[34], what, error));
    if (check_data) begin
      tb_check(c[31:0] === data, $sformatf("TAP-7: read data %08h after %s, expected %08h", c[31:0], what, data));
    end
  endtask

  task run_tap_error();
    logic [44:0] c;
    logic [31:0] v;
    logic [255:0] dout;
    bit          en_ok;

    env.apb.wr(lhs_env::R_CTRL, 32'h0);
    env.apb.wr(lhs_env::R_CMD_ADDR, 32'h2000_0000);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      env.apb.wr(lhs_env::R_CMD_PUSH, {11'h0, 5'd8, 6'h0, 2'd0, 3'h0, 5'(i)});
    end
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[8] === 1'b1, "REG-10: queue not full after sixteen pushes");

    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_REG), dout, en_ok);

    // Unmapped read, then a normal read
    tap_access(1'b0, 12'h134, 32'h0, c);
    repeat (12) env.tap.tms_step(1'b0);
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    check_captured(c, 1'b1, "a read of unmapped address 0x134", 32'h0, 1'b1);
    repeat (12) env.tap.tms_step(1'b0);

    // Unmapped write, captured at once while the next access starts
    tap_access(1'b1, 12'h7fc, 32'h1234_5678, c);
    check_captured(c, 1'b0, "a read of ID", lhs_env::ID_VALUE, 1'b1);
    repeat (12) env.tap.tms_step(1'b0);
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    check_captured(c, 1'b1, "a write to unmapped address 0x7FC");
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    tb_check(c[34] === 1'b0, $sformatf("TAP-8: ERROR still set once the next access has started (VALID %b BUSY %b)",
                                       c[32], c[33]));
    repeat (12) env.tap.tms_step(1'b0);

    // Write to an RO register
    tap_access(1'b1, lhs_env::R_ID, 32'h0bad_0bad, c);
    repeat (12) env.tap.tms_step(1'b0);
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    check_captured(c, 1'b1, "a write to the RO register ID");
    repeat (12) env.tap.tms_step(1'b0);

    // Push to the full queue
    tap_access(1'b1, lhs_env::R_CMD_PUSH, {11'h0, 5'd8, 6'h0, 2'd0, 3'h0, 5'd20}, c);
    check_captured(c, 1'b0, "a read of ID after a refused write", lhs_env::ID_VALUE, 1'b1);
    repeat (12) env.tap.tms_step(1'b0);
    tap_access(1'b0, lhs_env::R_QUEUE_STATUS, 32'h0, c);
    check_captured(c, 1'b1, "a push to the full queue");
    repeat (12) env.tap.tms_step(1'b0);
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    check_captured(c, 1'b0, "a read of QUEUE_STATUS after a refused push");
    tb_check(c[4:0] == 5'd16 && c[8] === 1'b1,
             $sformatf("REG-20: QUEUE_STATUS %08h after a refused TAP push", c[31:0]));
    repeat (12) env.tap.tms_step(1'b0);

    // A normal write after the error
    tap_access(1'b1, lhs_env::R_CGROUP, 32'h0000_0f0f, c);
    repeat (12) env.tap.tms_step(1'b0);
    tap_access(1'b0, lhs_env::R_CGROUP, 32'h0, c);
    check_captured(c, 1'b0, "a write to CGROUP[0]", 32'h0, 1'b1);
    repeat (12) env.tap.tms_step(1'b0);
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    check_captured(c, 1'b0, "a read of CGROUP[0]", 32'h0000_0f0f, 1'b1);

    // The refused accesses had no effect
    env.tap.tlr();
    env.tap.to_idle();
    repeat (4) env.tap.tms_step(1'b0);
    env.apb.rd(lhs_env::R_ID, v);
    tb_check(v === lhs_env::ID_VALUE, "REG-20: ID changed by a TAP write");
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[4:0] == 5'd16, $sformatf("REG-20: %0d queue entries after a refused TAP push", v[4:0]));
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      env.apb.wr(lhs_env::R_CMD_CANCEL, 32'(i));
    end
    env.apb.wr(lhs_env::R_CGROUP, 32'h0);
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[9] === 1'b1, "REG-11: queue not empty after the cancels");
  endtask

  // ===========================================================================
  // PRPG field of the debug segment
  // ===========================================================================

  // Section 9.9, PAR-30: bits 111:48 of the segment hold the stimulus PRPG.
  // After a session it is the state after the last load step, with and
  // without reseeding.
  task run_debug_prpg();
    lhs_session          s[2];
    logic [SEG_W-1:0] seg;
    bit                  sib_open;
    s[0] = plain_session(2, 17, 5, 8, CAPTURE_FULL);
    s[1] = plain_session(6, 9, 4, 5, CAPTURE_HALF_FULL);
    s[1].reseed = 1'b1;
    s[1].size_arrays();
    foreach (s[i]) begin
      env.launch(s[i]);
    end
    env.wait_records(1000000);
    foreach (s[i]) begin
      read_segment(s[i].part, seg, sib_open);
      tb_check(sib_open, $sformatf("TAP-12: SIB %0d opened does not capture 1", s[i].part));
      tb_check(seg[175:112] === s[i].exp_signature,
               $sformatf("section 9.9: partition %0d segment MISR %016h, signature %016h", s[i].part,
                         seg[175:112], s[i].exp_signature));
      tb_check(seg[111:48] === s[i].exp_prpg,
               $sformatf("section 9.9: partition %0d segment PRPG %016h, model %016h after the last step (reseed %0d)",
                         s[i].part, seg[111:48], s[i].exp_prpg, s[i].reseed));
    end
  endtask

  // ===========================================================================
  // Central reset with a budget request held
  // ===========================================================================

  // RST-1: pwr_ack_o is low while rst_ni is low (the environment's monitor
  // checks it at every edge of these resets). A request still high when the reset ends is a
  // new request and is acknowledged at once, because no session holds
  // tokens. Each phase reads ID in the first cycle after the reset.
  task pwr_drive(bit req, logic [LEVEL_W-1:0] level);
    @(negedge env.sys.clk_i);
    env.pwr.vif.level <= level;
    if (req) begin
      @(posedge env.pwr.vif.clk_i);
      @(negedge env.sys.clk_i);
    end
    env.pwr.vif.req <= req;
  endtask

  task wait_ack(bit value, int unsigned max_edges, string what, output int unsigned edges);
    edges = 0;
    while (env.pwr.vif.ack !== value && edges <= max_edges) begin
      @(posedge env.sys.clk_i);
      edges++;
    end
    tb_check(env.pwr.vif.ack === value,
             $sformatf("RST-1: pwr_ack_o not %b within %0d edges %s", value, max_edges, what));
  endtask

  // Called right after central_reset returns, at the edge where rst_ni rises
  task after_reset(logic [LEVEL_W-1:0] level, string what);
    logic [31:0] v;
    bit          err;
    int unsigned edges;
    fork
      env.apb.read(lhs_env::R_ID, v, err);
      wait_ack(1'b1, 12, $sformatf("after the central reset (%s)", what), edges);
    join
    tb_check(!err && v === lhs_env::ID_VALUE,
             $sformatf("REG-2: first access after the reset (%s) read ID %08h with error %0d", what, v, err));
    tb_info($sformatf("reset_pwr_req: %s, acknowledged %0d edges after the reset", what, edges));
    env.apb.rd(lhs_env::R_BUDGET, v);
    tb_check(v[30:28] == level && v[25:16] == 10'd1023,
             $sformatf("TOK-5: BUDGET %08h after the held request for level %0d (%s)", v, level, what));
    pwr_drive(1'b0, level);
    wait_ack(1'b0, 6, $sformatf("after the request fell (%s)", what), edges);
    env.pwr.level_acked = level;
  endtask

  task run_reset_pwr_req();
    lhs_session  s;
    int unsigned edges;
    int unsigned held;
    logic [NUM_PART-1:0] want;
    logic [31:0] v;

    env.reg_poll_enable  = 1'b0;
    env.ack_reset_strict = 1'b1;

    // Request seen but not yet acknowledged
    pwr_drive(1'b1, 3'd6);
    env.central_reset(8);
    after_reset(3'd6, "request before its acknowledge");

    // Request acknowledged and still held
    pwr_drive(1'b1, 3'd3);
    wait_ack(1'b1, 40, "for a rise", edges);
    env.central_reset(8);
    after_reset(3'd3, "request acknowledged and held");

    // Request raised during the reset
    fork
      env.central_reset(10);
      begin
        repeat (4) @(posedge env.sys.clk_i);
        pwr_drive(1'b1, 3'd5);
      end
    join
    after_reset(3'd5, "request raised in the reset");

    // The power-controller model's own request, with a reset between its
    // acknowledge and the fall of the request
    held = env.pwr.resets_held;
    fork
      env.pwr.request(3'd4);
      begin
        wait_ack(1'b1, 40, "for the model's request", edges);
        env.central_reset(8);
        tb_check(env.pwr.vif.req === 1'b1,
                 "RST-1: the power-controller model dropped its request in the central reset");
        wait_ack(1'b1, 12, "after the central reset (model's request)", edges);
        tb_info($sformatf("reset_pwr_req: model's request held, acknowledged %0d edges after the reset",
                          edges));
      end
    join
    tb_check(env.pwr.resets_held == held + 1,
             $sformatf("RST-1: the model saw %0d acknowledges taken by the reset, expected 1",
                       env.pwr.resets_held - held));
    tb_check(env.pwr.vif.ack === 1'b0 && env.pwr.level_acked == 3'd4,
             $sformatf("RST-1: model request ended with ack %b and level %0d", env.pwr.vif.ack,
                       env.pwr.level_acked));
    env.apb.rd(lhs_env::R_BUDGET, v);
    tb_check(v[30:28] == 3'd4 && v[25:16] == 10'd1023,
             $sformatf("TOK-5: BUDGET %08h after the model's request held across the reset", v));

    // Cut pending while a session holds tokens
    setup();
    env.reg_poll_enable = 1'b0;
    s = plain_session(2, 40, 40, 6, CAPTURE_FULL);
    env.launch(s);
    s.exp_record = 1'b0;
    wait_shifts(2, 20);
    pwr_drive(1'b1, 3'd0);
    repeat (2) @(posedge env.sys.clk_i);
    tb_check(env.pwr.vif.ack === 1'b0, "TOK-7: a cut below the held total acknowledged at once");
    env.central_reset(8);
    after_reset(3'd0, "cut pending");
    env.sb.pending[2].delete();
    env.parts[2].cur_sess = null;
    env.ring_tail = 0;
    foreach (env.sb.last_tag[p]) begin
      env.sb.last_tag[p] = '0;
    end
    want    = '0;
    want[2] = 1'b1;
    v       = '0;
    for (int n = 0; n < 400 && (v[NUM_PART-1:0] & want) != want; n++) begin
      repeat (100) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
    end
    tb_check(v[2] === 1'b1, "RST-2: the partition of the live session is not held after the reset");

    // Normal operation afterwards
    setup();
    env.reg_poll_enable = 1'b1;
    env.sw_release(2);
    repeat (3000) @(posedge env.sys.clk_i);
    s = plain_session(2, 9, 3, 5, CAPTURE_HALF_FULL);
    env.launch(s);
    env.wait_records(1000000);
  endtask

endclass

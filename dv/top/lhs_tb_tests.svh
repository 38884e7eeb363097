// =============================================================================
// lhs_tb_tests.svh
// Top-level tests
// =============================================================================

typedef class lhs_test_plain_smoke;
typedef class lhs_test_plain_cases;
typedef class lhs_test_plain_long;
typedef class lhs_test_multi_random;
typedef class lhs_test_reset;
typedef class lhs_test_budget;
typedef class lhs_test_tap;
typedef class lhs_test_model;
typedef class lhs_test_feature;
typedef class lhs_test_util;
typedef class lhs_test_regs;
typedef class lhs_test_corner;

// ===========================================================================
// Base
// ===========================================================================

class lhs_test_base;

  lhs_env env;
  string  name;

  function new(lhs_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  static function lhs_test_base create(string name, lhs_env env);
    lhs_test_plain_smoke  t_smoke;
    lhs_test_plain_cases  t_cases;
    lhs_test_plain_long   t_long;
    lhs_test_multi_random t_multi;
    lhs_test_reset        t_reset;
    lhs_test_budget       t_budget;
    lhs_test_tap          t_tap;
    lhs_test_model        t_model;
    lhs_test_feature      t_feat;
    lhs_test_util         t_util;
    lhs_test_regs         t_regs;
    lhs_test_corner       t_corner;
    if (name.len() > 4 && name.substr(0, 3) == "los_") begin
      return lhs_los_test(name, env);
    end
    case (name)
      "plain_smoke":    begin t_smoke  = new(env, name); return t_smoke;  end
      "plain_cases":    begin t_cases  = new(env, name); return t_cases;  end
      "plain_long":     begin t_long   = new(env, name); return t_long;   end
      "multi_random":   begin t_multi  = new(env, name); return t_multi;  end
      "reset_central",
      "reset_engine",
      "reset_por",
      "reset_tap":      begin t_reset  = new(env, name); return t_reset;  end
      "budget_cuts",
      "pwr_handshake":  begin t_budget = new(env, name); return t_budget; end
      "tap_idcode":     begin t_tap    = new(env, name); return t_tap;    end
      "model_selftest": begin t_model  = new(env, name); return t_model;  end
      "utilization":    begin t_util   = new(env, name); return t_util;   end
      "regs":           begin t_regs   = new(env, name); return t_regs;   end
      "xmask",
      "reseed",
      "low_toggle",
      "flush",
      "fail_window",
      "axi_error",
      "quiesce_timeout",
      "quiesce_late",
      "ring_full",
      "sw_abort",
      "unfundable",
      "bad_desc",
      "abort_race",
      "commit",
      "periodic",
      "all_engines",
      "record_lost",
      "reset_phases",
      "ramp",
      "cgroup":         begin t_feat   = new(env, name); return t_feat;   end
      "all_masked",
      "pause_launch",
      "cut_oldest",
      "pause_random",
      "toggle_rate",
      "openocd",
      "tap_error",
      "debug_prpg",
      "reset_pwr_req":  begin t_corner = new(env, name); return t_corner; end
      "soak",
      "flush_abort":    return lhs_soak_test(name, env);
      "mem_repair_race",
      "mem_repair_queued": return lhs_mem_repair_test(name, env);
      "flush_stale",
      "trig_merged":    return lhs_counts_test(name, env);
      default:          return lhs_more_test(name, env);
    endcase
  endfunction

  // Registers, then the first budget level
  // Registers, the first budget level, then the clocks of unused partitions
  // stop unless +ALL_CLOCKS is given
  virtual task setup();
    env.program_all();
    env.pwr.request(NUM_LEVELS - 1);
    env.reg_poll_enable = 1'b1;
    if (!$test$plusargs("ALL_CLOCKS")) begin
      env.keep_clocks('0);
    end
  endtask

  virtual task run();
  endtask

  // Alone in the block, a running plain session holds the price of a divider
  // next to the one PART_STATUS reports (TOK-4, TOK-22, section 8.5).
  task watch_tokens(lhs_session s);
    int unsigned checks = 0;
    while (s.t_record == 0) begin
      logic [31:0] st;
      int unsigned held;
      int unsigned d;
      int unsigned lo;
      int unsigned hi;
      repeat (tb_range(100, 300)) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(s.part * 4), st);
      env.read_held_total(held);
      if (s.t_record != 0) begin
        break;
      end
      d = st[18:14];
      if (st[2:0] == ROW_RUNNING && !st[13] && d >= DIV_MIN && d <= DIV_MAX) begin
        lo = env.session_cost(s, (d < DIV_MAX) ? d + 1 : DIV_MAX);
        hi = env.session_cost(s, (d > s.target_div && d > DIV_MIN) ? d - 1 : d);
        checks++;
        tb_check(held >= lo && held <= hi,
                 $sformatf("TOK: one session at divider %0d holds %0d, expected %0d to %0d", d, held, lo, hi));
      end
    end
    if ((int'(s.pattern_count) + 1) * int'(s.chain_len) * 8 > 4000) begin
      tb_check(checks > 0, "TOK: the token watch never saw the session running");
    end
  endtask

  // A plain-mode session on one partition with fixed shape
  function lhs_session plain_session(int unsigned part, int unsigned len, int unsigned patterns,
                                     int unsigned div, capture_order_e order);
    lhs_session s = new();
    s.max_len      = len;
    s.max_patterns = patterns;
    if (!s.randomize() with {
          part == local::part;
          chain_len == local::len;
          pattern_count == local::patterns;
          target_div == local::div;
          order == local::order;
          mode == TOGGLE_PLAIN;
          mask_mode == MASK_NONE;
          reseed == 0;
          flush == 0;
          x_enable == 0;
        }) begin
      tb_error("session randomization failed");
    end
    return s;
  endfunction

endclass

// ===========================================================================
// Plain mode, one session end to end
// ===========================================================================

class lhs_test_plain_smoke extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    lhs_session s;
    setup();
    s = plain_session(3, 17, 4, 8, CAPTURE_FULL);
    env.launch(s);
    fork
      watch_tokens(s);
    join_none
    env.wait_records(400000);
    check_interrupt();
    check_debug_segment(s);
  endtask

  // TAP-12, TAP-13, section 9.9: open SIB p, then read the engine's debug
  // segment. After the session the MISR field holds the final signature.
  task check_debug_segment(lhs_session s);
    logic [255:0] din;
    logic [255:0] dout;
    bit           en_ok;
    int unsigned  p = s.part;
    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_SIB), dout, en_ok);
    din    = '0;
    din[p] = 1'b1;
    env.tap.shift(1'b0, NUM_PART, din, dout, en_ok);
    repeat (8) env.tap.tms_step(1'b0);
    env.tap.shift(1'b0, NUM_PART + 224, din, dout, en_ok);
    tb_check(dout[p + 224] === 1'b1, "TAP-12: open SIB does not capture 1");
    tb_check(dout[p + 112 +: 64] === s.exp_signature,
             $sformatf("TAP-13: debug segment MISR %016h, final signature %016h", dout[p + 112 +: 64],
                       s.exp_signature));
    tb_check(dout[p + 11] === 1'b0 && dout[p + 8] === 1'b0,
             $sformatf("TAP-13: debug segment shows live %b held %b after the session", dout[p + 8],
                       dout[p + 11]));
    env.tap.tlr();
  endtask

  // REG-7, REG-8: sticky cause, level output, write-1-to-clear
  task check_interrupt();
    logic [31:0] v;
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_SESSION_DONE] === 1'b1, "REG: SESSION_DONE not set after the record");
    tb_check(v[lhs_env::IRQ_SESSION_FAIL] === 1'b0, "REG: SESSION_FAIL set by a passing session");
    tb_check(env.ras.vif.irq === 1'b1, "REG-8: irq_o low with SESSION_DONE set and enabled");
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'h1);
    repeat (2) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_SESSION_DONE] === 1'b0, "REG-7: SESSION_DONE not cleared by writing 1");
    tb_check(env.ras.vif.irq === 1'b0, "REG-8: irq_o still high after the cause was cleared");
  endtask

endclass

// ===========================================================================
// Plain mode over chain lengths, pattern counts, dividers and orders
// ===========================================================================

class lhs_test_plain_cases extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned lens[$];
    int unsigned k = 0;
    int unsigned set;

    // +CASES=0 runs chain lengths 1 and 2, +CASES=1 lengths 17 and 256
    if (!$value$plusargs("CASES=%d", set)) begin
      set = 2;
    end
    if (set != 1) begin
      lens.push_back(1);
      lens.push_back(2);
    end
    if (set != 0) begin
      lens.push_back(17);
      lens.push_back(256);
      k = 10;
    end
    setup();
    foreach (lens[i]) begin
      for (int o = 0; o < 4; o++) begin
        lhs_session  s;
        int unsigned pats;
        int unsigned div;
        pats = (lens[i] >= 256) ? tb_range(1, 2) : (lens[i] > 2) ? tb_range(1, 20) : tb_range(1, 64);
        div  = tb_range(DIV_MIN, DIV_MAX);
        s    = plain_session(k % NUM_PART, lens[i], pats, div, capture_order_e'(o));
        s.window_exp = 5'(tb_range(0, 3));
        env.launch(s);
        fork
          watch_tokens(s);
        join_none
        env.wait_records(2000000);
        k += 5;
      end
    end
  endtask

endclass

// ===========================================================================
// Plain mode at the largest chain length
// ===========================================================================

class lhs_test_plain_long extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    lhs_session s;
    setup();
    s = plain_session(11, MAX_CHAIN_LEN, 2, DIV_MIN, CAPTURE_FULL_HALF);
    env.launch(s);
    env.wait_records(2000000);
  endtask

endclass

// ===========================================================================
// Several engines at once under random traffic
// ===========================================================================

class lhs_test_multi_random extends lhs_test_base;

  int unsigned num_sessions;

  function new(lhs_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("SESSIONS=%d", num_sessions)) begin
      num_sessions = 12;
    end
  endfunction

  virtual task run();
    bit used[NUM_PART];
    setup();
    env.axi.lat_max      = 60;
    env.axi.ar_ready_pct = 40;
    env.axi.w_ready_pct  = 50;
    env.ras.ready_pct    = 30;
    for (int i = 0; i < num_sessions; i++) begin
      lhs_session s = new();
      int unsigned p;
      s.max_len      = 16;
      s.max_patterns = 12;
      do begin
        p = tb_range(0, NUM_PART - 1);
      end while (used[p]);
      used[p] = 1'b1;
      if (!s.randomize() with { part == p; }) begin
        tb_error("session randomization failed");
      end
      s.corrupt_window = tb_chance(15) ? 0 : -1;
      env.launch(s);
      repeat (tb_range(0, 300)) @(posedge env.sys.clk_i);
    end
    env.wait_records(3000000);
    tb_check(env.token_max_seen > 0, "no cost was ever seen at the partition ports");
  endtask

endclass

// ===========================================================================
// Reset of one domain in mid-traffic
// ===========================================================================

class lhs_test_reset extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    lhs_session victim;
    lhs_session other;
    setup();
    victim = plain_session(5, 40, 40, 8, CAPTURE_FULL);
    other  = plain_session(9, 12, 6, 6, CAPTURE_HALF);
    env.launch(victim);
    env.launch(other);

    // Reset once the victim is shifting
    wait_shifting(5, 20);
    case (name)
      "reset_central": run_central(victim, other);
      "reset_engine":  run_engine(victim);
      "reset_por":     run_por(victim);
      default:         run_tap();
    endcase

    // The partition serves a new session afterwards
    recover(victim.part);
  endtask

  task wait_shifting(int unsigned p, int unsigned shifts);
    int unsigned n = 0;
    int unsigned start = env.parts[p].shifts[0];
    while (env.parts[p].shifts[0] < start + shifts) begin
      @(posedge env.sys.clk_i);
      n++;
      if (n > 500000) begin
        tb_error($sformatf("partition %0d never started shifting", p));
        break;
      end
    end
  endtask

  task wait_held(logic [NUM_PART-1:0] want);
    logic [31:0] v;
    int unsigned n = 0;
    do begin
      repeat (100) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
      n++;
    end while ((v[NUM_PART-1:0] & want) != want && n < 400);
    tb_check((v[NUM_PART-1:0] & want) == want,
             $sformatf("HELD reads %06h, expected bits %06h set", v[NUM_PART-1:0], want));
  endtask

  task release_part(int unsigned p);
    logic [31:0] v;
    logic [31:0] st;
    env.sw_release(p);
    repeat (3000) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_HELD, v);
    env.apb.rd(lhs_env::R_PART_STATUS + 12'(p * 4), st);
    tb_check(v[p] === 1'b0, $sformatf("SES-17: partition %0d still held after RELEASE, PART_STATUS %08h", p, st));
    tb_check(env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0
             && env.parts[p].vif.part_reset === 1'b0,
             $sformatf("PAR-6: partition %0d outputs not deasserted after RELEASE", p));
  endtask

  task recover(int unsigned p);
    lhs_session s = plain_session(p, 9, 3, 5, CAPTURE_HALF_FULL);
    env.launch(s);
    env.wait_records(2000000);
  endtask

  // RST-2: no records for live sessions, live partitions held, idle ones untouched
  task run_central(lhs_session victim, lhs_session other);
    logic [NUM_PART-1:0] want;
    victim.exp_record = 1'b0;
    other.exp_record  = 1'b0;
    env.central_reset(8);
    fork
      check_ready_after_reset();
    join_none
    apb_first_cycle();
    env.sb.pending[victim.part].delete();
    env.sb.pending[other.part].delete();
    env.parts[victim.part].cur_sess = null;
    env.parts[other.part].cur_sess  = null;
    env.ring_tail = 0;
    foreach (env.sb.last_tag[p]) begin
      env.sb.last_tag[p] = '0;
    end
    tb_check(env.parts[0].vif.clamp === 1'b0 && env.parts[0].vif.quiesce_req === 1'b0,
             "RST-2: an idle partition was touched by the central reset");
    want = '0;
    want[victim.part] = 1'b1;
    if (env.parts[other.part].running) begin
      want[other.part] = 1'b1;
    end
    wait_held(want);
    tb_check(env.parts[victim.part].vif.clamp === 1'b1 && env.parts[victim.part].vif.part_reset === 1'b1,
             "RST-2: a partition with a live session is not left clamped and in reset");
    setup();
    release_part(victim.part);
    if (want[other.part]) begin
      release_part(other.part);
    end
  endtask

  // RST-3: record with ENGINE_RESET, sequencer outputs unchanged, held afterwards
  task run_engine(lhs_session victim);
    logic q_before;
    logic c_before;
    logic [NUM_PART-1:0] want;
    victim.exp_status = STATUS_ENGINE_RESET;
    q_before = env.parts[victim.part].vif.quiesce_req;
    c_before = env.parts[victim.part].vif.clamp;
    fork
      env.engine_reset(victim.part, 30);
      begin
        repeat (5) @(posedge env.parts[victim.part].vif.clk_i);
        tb_check(env.parts[victim.part].vif.quiesce_req === q_before
                 && env.parts[victim.part].vif.clamp === c_before,
                 "RST-3: engine reset changed quiesce_req_o or clamp_o");
        tb_check(env.parts[victim.part].vif.scan_en === 1'b0, "RST-3: scan enable high in engine reset");
      end
    join
    env.wait_records(2000000);
    tb_check(env.ras.count(RAS_SESSION, victim.part, STATUS_ENGINE_RESET) > 0,
             "RST-3: no RAS report for the engine reset");
    want = '0;
    want[victim.part] = 1'b1;
    wait_held(want);
    release_part(victim.part);
  endtask

  // RST-4: sequencer back to idle, session ended
  task run_por(lhs_session victim);
    victim.exp_status = STATUS_ENGINE_RESET;
    env.por_reset(victim.part, 30);
    @(posedge env.parts[victim.part].vif.clk_i);
    tb_check(env.parts[victim.part].vif.clamp === 1'b0 && env.parts[victim.part].vif.quiesce_req === 1'b0
             && env.parts[victim.part].vif.part_reset === 1'b0,
             "RST-4: partition outputs not idle after the power-on reset");
    env.wait_records(2000000);
  endtask

  // RST-5: TAP reset while sessions run, IDCODE at once, sessions unaffected
  task run_tap();
    logic [255:0] dout;
    bit           en_ok;
    env.tap.trst_pulse();
    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b0, 32, '0, dout, en_ok);
    tb_check(dout[31:0] === lhs_env::TAP_IDCODE, "RST-5: IDCODE not selected after TAP reset");
    env.wait_records(2000000);
  endtask

  // RST-1, MEM-8, MEM-18: RREADY and BREADY stay low until the internal reset
  // is released at the second rising edge after rst_ni rises, and are high in
  // every cycle from the third rising edge on. Called at the edge where rst_ni
  // rises; a sample at an edge gives the value of the cycle it ends.
  task check_ready_after_reset();
    for (int e = 1; e <= 6; e++) begin
      @(posedge env.sys.clk_i);
      if (e <= 2) begin
        tb_check(env.axi.vif.rready === 1'b0 && env.axi.vif.bready === 1'b0,
                 $sformatf("RST-1: RREADY %b BREADY %b before the internal reset is released (edge %0d)",
                           env.axi.vif.rready, env.axi.vif.bready, e));
      end else if (e >= 4) begin
        tb_check(env.axi.vif.rready === 1'b1 && env.axi.vif.bready === 1'b1,
                 $sformatf("MEM-8, MEM-18: RREADY %b BREADY %b in the cycle after rising edge %0d past the reset",
                           env.axi.vif.rready, env.axi.vif.bready, e - 1));
      end
    end
  endtask

  // Called at the edge where rst_ni rises, so the setup cycle of this read
  // is the first cycle after the reset.
  task apb_first_cycle();
    logic [31:0] v;
    bit          err;
    env.apb.read(lhs_env::R_ID, v, err);
    tb_check(!err && v === lhs_env::ID_VALUE,
             $sformatf("REG-2: first access after reset read ID %h with error %0d", v, err));
    env.check_reset_values("after a central reset in mid-traffic");
  endtask

endclass

// ===========================================================================
// Budget raises and cuts
// ===========================================================================

class lhs_test_budget extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    env.level_budget[0]  = 10;
    env.ack_timing_check = 1'b1;
    setup();
    if (name == "pwr_handshake") begin
      run_handshake();
      return;
    end
    env.sb.strict_timing = 1'b0;
    for (int i = 0; i < 8; i++) begin
      lhs_session s = new();
      s.max_len      = 32;
      s.max_patterns = 24;
      if (!s.randomize() with { part == 2 * i + 1; }) begin
        tb_error("session randomization failed");
      end
      env.launch(s);
    end
    fork
      begin
        for (int k = 0; k < 12; k++) begin
          repeat (tb_range(200, 3000)) @(posedge env.sys.clk_i);
          env.pwr.request(LEVEL_W'(tb_range(0, NUM_LEVELS - 1)));
        end
        env.pwr.request(NUM_LEVELS - 1);
      end
    join_none
    env.wait_records(3000000);
    check_ack_timing();
  endtask

  // Raises and cuts with no session: acknowledge timing and BUDGET readback
  task run_handshake();
    for (int k = 0; k < 16; k++) begin
      logic [LEVEL_W-1:0] level = LEVEL_W'(tb_range(0, NUM_LEVELS - 1));
      int unsigned        in_force;
      int unsigned        acked;
      env.pwr.request(level);
      repeat (tb_range(1, 20)) @(posedge env.sys.clk_i);
      env.read_budget(in_force, acked);
      tb_check(acked == env.budget_of(level) && in_force == acked,
               $sformatf("TOK-5: BUDGET reads acked %0d in force %0d after level %0d, expected %0d",
                         acked, in_force, level, env.budget_of(level)));
    end
    check_ack_timing();
  endtask

  // A rise is acknowledged at once
  task check_ack_timing();
    foreach (env.pwr.history[i]) begin
      lhs_pwr_event ev = env.pwr.history[i];
      if (env.budget_of(ev.level) >= env.budget_of(ev.prev_level)) begin
        tb_check(ev.t_ack - ev.t_req < 200 * 3334,
                 $sformatf("TOK: rise to level %0d acknowledged after %0t", ev.level, ev.t_ack - ev.t_req));
      end
    end
  endtask

endclass

// ===========================================================================
// TAP: IDCODE after Test-Logic-Reset and BYPASS
// ===========================================================================

class lhs_test_tap extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    logic [255:0] dout;
    logic [255:0] din;
    logic [31:0]  v;
    bit           en_ok;
    bit           err;

    env.keep_clocks('0);

    // TAP-1: IDCODE after Test-Logic-Reset through TMS
    env.tap.tlr();
    env.tap.to_idle();
    check_idcode("Test-Logic-Reset through TMS");

    // TAP-2: instruction capture value
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_BYPASS), dout, en_ok);
    tb_check(en_ok, "TAP-4: tdo_en_o low in Shift-IR");
    tb_check(dout[4:0] === 5'b00001, $sformatf("TAP-2: IR captured %b, expected 00001", dout[4:0]));

    // TAP-5: BYPASS is one bit and captures 0
    check_bypass("BYPASS");

    // TAP-3: an unlisted code selects the bypass register
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(5'h05), dout, en_ok);
    check_bypass("unlisted code 0x05");

    // TAP-1: IDCODE after trst_ni
    env.tap.trst_pulse();
    env.tap.tlr();
    env.tap.to_idle();
    check_idcode("trst_ni");

    // TAP-6 to TAP-9: register read through the TAP, APB locked meanwhile
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_REG), dout, en_ok);
    repeat (4) env.tap.tms_step(1'b0);
    env.apb.read(lhs_env::R_ID, v, err);
    tb_check(err === 1'b1 && v === 32'h0, "TAP-6: APB read not refused while REG_ACCESS holds the lock");
    din = '0;
    din[43:32] = lhs_env::R_VERSION;
    env.tap.shift(1'b0, lhs_env::TAP_REG_DR_W, din, dout, en_ok);
    repeat (10) env.tap.tms_step(1'b0);
    env.tap.shift(1'b0, lhs_env::TAP_REG_DR_W, '0, dout, en_ok);
    tb_check(dout[32] === 1'b1 && dout[33] === 1'b0,
             $sformatf("TAP-9: REG_ACCESS VALID %b BUSY %b after 10 TCK cycles", dout[32], dout[33]));
    tb_check(dout[31:0] === lhs_env::VERSION_VALUE,
             $sformatf("TAP-7: VERSION read through the TAP as %08h", dout[31:0]));

    // TAP-10: Test-Logic-Reset releases the lock
    env.tap.tlr();
    env.tap.to_idle();
    repeat (2) env.tap.tms_step(1'b0);
    env.apb.read(lhs_env::R_ID, v, err);
    tb_check(err === 1'b0 && v === lhs_env::ID_VALUE, "TAP-10: APB still locked after Test-Logic-Reset");

    // TAP-12, TAP-14: 24 closed SIBs after Test-Logic-Reset
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_SIB), dout, en_ok);
    din = {$urandom, $urandom};
    din[23:0] = '0;
    env.tap.shift(1'b0, 48, din, dout, en_ok);
    tb_check(dout[23:0] === 24'h0, $sformatf("TAP-14: SIBs captured %06h after reset", dout[23:0]));
    tb_check(dout[47:24] === din[23:0], "TAP: SIB chain with every SIB closed is not 24 bits long");
  endtask

  task check_idcode(string when);
    logic [255:0] dout;
    bit           en_ok;
    env.tap.shift(1'b0, 32, '0, dout, en_ok);
    tb_check(en_ok, "TAP-4: tdo_en_o low in Shift-DR");
    tb_check(dout[31:0] === lhs_env::TAP_IDCODE,
             $sformatf("TAP-1: IDCODE %08h after %s, expected %08h", dout[31:0], when, lhs_env::TAP_IDCODE));
  endtask

  task check_bypass(string what);
    logic [255:0] dout;
    logic [255:0] din;
    bit           en_ok;
    din = {$urandom, $urandom, $urandom, $urandom};
    env.tap.shift(1'b0, 65, din, dout, en_ok);
    tb_check(dout[0] === 1'b0 && dout[64:1] === din[63:0],
             $sformatf("TAP-5: %s is not a one-bit register that captures 0", what));
  endtask

endclass

// ===========================================================================
// Reference model against independent formulations
// ===========================================================================

class lhs_test_model extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    for (int i = 0; i < 40; i++) begin
      lhs_session s = new();
      s.max_len      = (i < 4) ? i + 1 : 40;
      s.max_patterns = 12;
      if (!s.randomize()) begin
        tb_error("session randomization failed");
      end
      check_serial(s);
    end
    check_pricing();
    check_sequences();
  endtask

  // Berlekamp-Massey: the shortest linear recurrence of a bit sequence, as a
  // connection polynomial with bit 0 set
  static function logic [128:0] berlekamp_massey(bit seq[], output int unsigned degree);
    logic [128:0] c;
    logic [128:0] b;
    logic [128:0] t;
    int           l;
    int           m;
    c = 1;
    b = 1;
    l = 0;
    m = 1;
    for (int n = 0; n < seq.size(); n++) begin
      bit d = seq[n];
      for (int i = 1; i <= l; i++) begin
        d ^= c[i] & seq[n - i];
      end
      if (!d) begin
        m++;
      end else if (2 * l <= n) begin
        t = c;
        c = c ^ (b << m);
        l = n + 1 - l;
        b = t;
        m = 1;
      end else begin
        c = c ^ (b << m);
        m++;
      end
    end
    degree = l;
    return c;
  endfunction

  static function logic [128:0] reverse_poly(logic [128:0] c, int unsigned degree);
    logic [128:0] r = '0;
    for (int i = 0; i <= degree; i++) begin
      r[degree - i] = c[i];
    end
    return r;
  endfunction

  // The sequence of one stage of each register has the table's polynomial
  task check_sequences();
    string names[4] = '{"PRPG", "weighting PRPG", "mask PRPG", "MISR"};
    for (int k = 0; k < 4; k++) begin
      int unsigned  width = (k == 1) ? WEIGHT_PRPG_W : 64;
      bit           seq[];
      logic [63:0]  st;
      logic [128:0] c;
      logic [128:0] want;
      int unsigned  degree;
      seq = new[4 * width];
      st  = tb_rand64();
      if (width < 64) begin
        st[63:32] = '0;
      end
      for (int n = 0; n < seq.size(); n++) begin
        seq[n] = st[width - 1];
        case (k)
          0:       st = lhs_dp_state::prpg_next(st);
          1:       st = 64'(lhs_dp_state::weight_next(st[31:0]));
          2:       st = lhs_dp_state::mask_next(st);
          default: st = lhs_dp_state::misr_next(st, 64'h0);
        endcase
      end
      c    = berlekamp_massey(seq, degree);
      want = lhs_dp_state::poly_of(k);
      tb_check(degree == width && (c == want || reverse_poly(c, degree) == want),
               $sformatf("model: %s sequence has polynomial %0h of degree %0d, table %0h", names[k], c, degree,
                         want));
    end
  endtask

  // The session shifted cell by cell through a partition model's chains
  task check_serial(lhs_session s);
    lhs_part_model pm;
    lhs_dp_state   st;
    lhs_part_func  f;
    logic [255:0]  cells[];
    logic [255:0]  xs[];
    logic [255:0]  mask;
    logic [63:0]   windows[$];
    int unsigned   len;
    int unsigned   seed_index;
    int unsigned   win_size;
    bit            have_resp;

    f  = env.funcs[s.part];
    s.cover_x(f.x_chains());
    lhs_ref_model::predict(s, f);
    tb_check(!s.exp_x_leak, "model: X reaches the compactor through a covering mask");
    pm = new(null, s.part, f);
    pm.set_length(s.chain_len);
    st = new();
    st.load(s);
    len        = s.chain_len;
    win_size   = 1 << s.window_exp;
    seed_index = 0;
    have_resp  = 1'b0;
    mask       = '0;

    for (int unsigned n = 0; n < s.pattern_count; n++) begin
      if (s.reseed) begin
        st.reseed(s.seeds[seed_index++]);
        if (s.mask_mode == MASK_PRPG) begin
          st.mask_reseed(s.seeds[seed_index++]);
        end
      end
      st.begin_load();
      for (int unsigned k = 0; k < len; k++) begin
        logic [255:0] vin = st.shift_input();
        logic [255:0] out = pm.scan_out();
        logic [255:0] xo  = '0;
        for (int c = 0; c < 256; c++) begin
          xo[c] = (out[c] === 1'bx);
        end
        if (have_resp) begin
          st.unload(out & ~xo, xo, mask, s);
        end
        for (int g = 0; g < NUM_GROUPS; g++) begin
          pm.shift_group(g, vin[g*16+:16]);
        end
      end
      if (have_resp && ((n % win_size) == 0 || n == s.pattern_count)) begin
        windows.push_back(st.misr);
      end
      pm.get_cells(cells, xs);
      for (int i = 0; i < len; i++) begin
        if (cells[i] !== s.exp_loads[n][i]) begin
          tb_error($sformatf("model: serial load of pattern %0d cell %0d differs", n, i));
          break;
        end
      end
      tb_checks++;
      case (s.order)
        CAPTURE_FULL:      repeat (2) f.capture(cells, xs, len, 1'b0, s.x_enable);
        CAPTURE_HALF:      repeat (2) f.capture(cells, xs, len, 1'b1, s.x_enable);
        CAPTURE_FULL_HALF: begin
          repeat (2) f.capture(cells, xs, len, 1'b0, s.x_enable);
          repeat (2) f.capture(cells, xs, len, 1'b1, s.x_enable);
        end
        default: begin
          repeat (2) f.capture(cells, xs, len, 1'b1, s.x_enable);
          repeat (2) f.capture(cells, xs, len, 1'b0, s.x_enable);
        end
      endcase
      pm.put_cells(cells, xs);
      have_resp = 1'b1;
      mask      = st.pattern_mask(s, n);
    end
    for (int unsigned k = 0; k < len; k++) begin
      logic [255:0] out = pm.scan_out();
      logic [255:0] xo  = '0;
      for (int c = 0; c < 256; c++) begin
        xo[c] = (out[c] === 1'bx);
      end
      st.unload(out & ~xo, xo, mask, s);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        pm.shift_group(g, '0);
      end
    end
    windows.push_back(st.misr);
    tb_check(windows.size() == s.exp_windows.size(),
             $sformatf("model: serial run closed %0d windows, block %0d", windows.size(),
                       s.exp_windows.size()));
    foreach (windows[i]) begin
      if (i < s.exp_windows.size()) begin
        tb_check(windows[i] == s.exp_windows[i],
                 $sformatf("model: window %0d serial %016h, block %016h", i, windows[i],
                           s.exp_windows[i]));
      end
    end
    tb_check(st.misr == s.exp_signature,
             $sformatf("model: serial signature %016h, block %016h (%s)", st.misr, s.exp_signature,
                       s.describe()));
  endtask

  // Prices against the formula written out with real division
  task check_pricing();
    for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
      tb_check(lhs_ref_model::rate(d) == RATE_TABLE[d],
               $sformatf("model: rate(%0d) = %0d, table %0d", d, lhs_ref_model::rate(d), RATE_TABLE[d]));
    end
    for (int b = 0; b < 1024; b += 73) begin
      for (int f = 0; f < 16; f++) begin
        for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
          real exact = real'(b) * real'(f) * real'(RATE_TABLE[d]) / 128.0;
          int unsigned want = int'($ceil(exact));
          tb_check(lhs_ref_model::cost(b, f, d) == want,
                   $sformatf("model: cost(%0d, %0d, %0d) = %0d, expected %0d", b, f, d,
                             lhs_ref_model::cost(b, f, d), want));
        end
      end
    end

    // MBS-8: a memory session at divider 16 costs its memory base cost
    for (int b = 0; b < 1024; b += 31) begin
      for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
        int unsigned want = int'($ceil(real'(b) * real'(RATE_TABLE[d]) / 16.0));
        tb_check(lhs_ref_model::mem_cost(b, d) == want && (d != DIV_MAX || want == b),
                 $sformatf("model: memory cost(%0d, %0d) = %0d, expected %0d", b, d, lhs_ref_model::mem_cost(b, d),
                           want));
      end
    end
  endtask

endclass

// ===========================================================================
// Directed features and error paths
// ===========================================================================

class lhs_test_feature extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  function lhs_session session(int unsigned part, int unsigned len, int unsigned patterns);
    lhs_session s = plain_session(part, len, patterns, tb_range(DIV_MIN, DIV_MAX),
                                  capture_order_e'(tb_range(0, 3)));
    return s;
  endfunction

  virtual task run();
    setup();
    case (name)
      "xmask":           run_xmask();
      "reseed":          run_reseed();
      "low_toggle":      run_low_toggle();
      "flush":           run_flush();
      "fail_window":     run_fail_window();
      "axi_error":       run_axi_error();
      "quiesce_timeout": run_quiesce(QACK_NEVER);
      "quiesce_late":    run_quiesce(QACK_LATE);
      "ring_full":       run_ring_full();
      "sw_abort":        run_sw_abort();
      "unfundable":      run_unfundable();
      "bad_desc":        run_bad_desc();
      "abort_race":      run_abort_race();
      "commit":          run_commit();
      "periodic":        run_periodic();
      "all_engines":     run_all_engines();
      "record_lost":     run_record_lost();
      "reset_phases":    run_reset_phases();
      "ramp":            run_ramp();
      default:           run_cgroup();
    endcase
  endtask

  // Memory masks with X sources, short chains and slow reads
  task run_xmask();
    env.axi.lat_min = 40;
    env.axi.lat_max = 120;
    for (int i = 0; i < 4; i++) begin
      lhs_session s = session(4 + i, (i == 0) ? 2 : tb_range(1, 16), tb_range(8, 24));
      s.mask_mode  = MASK_MEMORY;
      s.mask_count = 7'(tb_range(1, 9));
      s.x_enable   = 1'b1;
      s.order      = CAPTURE_FULL_HALF;
      s.size_arrays();
      env.launch(s);
    end
    env.wait_records(3000000);
  endtask

  // Per-pattern reseeding, also with PRPG masks, on short chains
  task run_reseed();
    env.axi.lat_min = 20;
    env.axi.lat_max = 90;
    for (int i = 0; i < 6; i++) begin
      lhs_session s = session(2 * i, tb_range(1, 8), tb_range(8, 30));
      s.reseed    = 1'b1;
      s.mask_mode = (i % 2) ? MASK_PRPG : MASK_NONE;
      s.size_arrays();
      env.launch(s);
    end
    env.wait_records(3000000);
  endtask

  // Each weight alone on its own partition, toggle rate measured at the ports
  task run_low_toggle();
    real limit[NUM_MODES] = '{1.0, 0.5, 0.25, 0.125};
    for (int m = 1; m < NUM_MODES; m++) begin
      lhs_session s = session(m + 12, 48, 8);
      real        rate;
      s.mode = toggle_mode_e'(m);
      env.parts[m + 12].toggle_bits  = 0;
      env.parts[m + 12].toggle_total = 0;
      env.launch(s);
      env.wait_records(3000000);
      rate = real'(env.parts[m + 12].toggle_bits) / real'(env.parts[m + 12].toggle_total);
      tb_info($sformatf("mode %0d: chain-input toggle rate %0.4f", m, rate));
      tb_check(rate <= limit[m],
               $sformatf("DP: toggle rate %0.4f in mode %0d above %0.3f", rate, m, limit[m]));
    end
  endtask

  // A passing flush, then a flush with one broken chain
  task run_flush();
    lhs_session s;
    s = session(7, 20, 3);
    s.flush = 1'b1;
    env.launch(s);
    env.wait_records(1000000);
    s = session(8, 20, 3);
    s.flush        = 1'b1;
    s.broken_chain = 77;
    env.launch(s);
    env.wait_records(1000000);
  endtask

  // A corrupted expected signature names its window
  task run_fail_window();
    lhs_session s = session(6, 9, 24);
    s.window_exp     = 5'd2;
    s.corrupt_window = 3;
    env.launch(s);
    env.wait_records(1000000);
  endtask

  // A read error on the seeds of one session aborts it alone
  task run_axi_error();
    lhs_session bad  = session(3, 10, 20);
    lhs_session good = session(4, 10, 6);
    bad.reseed = 1'b1;
    bad.size_arrays();
    env.prepare(bad);
    env.axi.add_error(bad.seed_addr + 32'h40, bad.seed_addr + 32'h47, AXI_RESP_SLVERR, 1'b1, 1'b0);
    bad.exp_status = STATUS_AXI_ERROR;
    env.launch_prepared(bad);
    env.launch(good);
    env.wait_records(2000000);
    check_held(bad.part, 1'b1);
  endtask

  // No acknowledge, or one after the timeout
  task run_quiesce(lhs_qack_e how);
    lhs_session s = session(10, 10, 4);
    logic [31:0] v;
    env.parts[10].qack_mode = how;
    env.parts[10].qack_late = 70000;
    s.want_status = STATUS_QUIESCE_TIMEOUT;
    env.sb.check_loads = 1'b0;
    env.launch(s);
    env.wait_records(2000000);
    check_held(10, 1'b1);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_QUIESCE_TIMEOUT] === 1'b1, "REG: QUIESCE_TIMEOUT not set after a timeout");
    tb_check(env.parts[10].violations == 0, "PART: scan after a quiesce timeout");
  endtask

  // Back-to-back sessions on one partition with a full ring, then drained
  task run_ring_full();
    env.ring_size = 2;
    env.program_all();
    env.sw_hold = 1'b1;
    for (int i = 0; i < 4; i++) begin
      lhs_session s = session(5, 6, 3);
      env.launch(s);
    end
    repeat (15000) @(posedge env.sys.clk_i);
    env.sw_hold = 1'b0;
    env.wait_records(3000000);
  endtask

  // Software abort in mid-session, then release
  task run_sw_abort();
    lhs_session s = session(12, 30, 40);
    logic [31:0] v;
    s.want_status = STATUS_SOFTWARE_ABORT;
    env.sb.check_loads = 1'b0;
    env.launch(s);
    while (env.parts[12].shifts[0] < 50) begin
      @(posedge env.sys.clk_i);
    end
    env.sw_abort(12);
    env.wait_records(1000000);
    check_held(12, 1'b1);
    env.sw_release(12);
    repeat (2000) @(posedge env.sys.clk_i);
    check_held(12, 1'b0);
    tb_check(env.parts[12].vif.clamp === 1'b0 && env.parts[12].vif.quiesce_req === 1'b0
             && env.parts[12].vif.part_reset === 1'b0, "SES: partition not returned after RELEASE");
  endtask

  // TOK-14, TOK-15: an aged command whose start cost exceeds the ramp step is
  // never admitted and blocks nobody
  task run_unfundable();
    lhs_session  big;
    logic [31:0] v;
    env.base[0]    = 200;
    env.ramp_step  = 150;
    env.wait_bound = 500;
    env.program_all();
    big = session(0, 8, 2);
    big.exp_record = 1'b0;
    env.prepare(big);
    big.exp_record = 1'b0;
    env.push_only(big);
    for (int i = 0; i < 6; i++) begin
      env.launch(session(3 + i, tb_range(4, 16), tb_range(2, 6)));
    end
    env.wait_records(2000000);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_UNFUNDABLE] === 1'b1, "TOK-14: UNFUNDABLE not set");
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[4:0] == 5'd1, $sformatf("TOK-14: queue holds %0d commands, expected the unfundable one", v[4:0]));
    tb_check(env.parts[0].sessions_seen == 0, "TOK-14: the unfundable command reached its partition");
    env.apb.wr(lhs_env::R_CMD_CANCEL, 32'd0);
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[9] === 1'b1, "REG-11: queue not empty after cancelling the unfundable command");
  endtask

  // SES-8, MEM-21: every descriptor check, and a read error on a descriptor
  // beat, end the session before the partition is touched
  task run_bad_desc();
    logic [31:0] v;
    for (int k = 0; k <= 14; k++) begin
      lhs_session  s = session(k, 8, 4);
      logic [63:0] w;
      int unsigned word;
      case (k)
        9:  s.mode      = TOGGLE_QUART;
        10: s.mask_mode = MASK_PRPG;
        11: s.reseed    = 1'b1;
        12: s.mask_mode = MASK_MEMORY;
        default: ;
      endcase
      s.size_arrays();
      env.prepare(s);
      case (k)
        0:  begin word = 0; w = env.axi.read64(s.desc_addr); w[15:0] = 16'h4C43;                  end
        1:  begin word = 0; w = env.axi.read64(s.desc_addr); w[26:16] = '0;                       end
        2:  begin word = 0; w = env.axi.read64(s.desc_addr); w[47:27] = '0;                       end
        3:  begin word = 0; w = env.axi.read64(s.desc_addr); w[52:48] = 5'd21;                    end
        4:  begin word = 0; w = env.axi.read64(s.desc_addr); w[56:55] = 2'd3;                     end
        5:  begin word = 0; w = env.axi.read64(s.desc_addr); w[56:55] = 2'd1; w[63:57] = '0;      end
        6:  begin word = 1; w = env.axi.read64(s.desc_addr + 8); w[40] = 1'b1;                    end
        7:  begin word = 2; w = 64'h0;                                                             end
        8:  begin word = 3; w = env.axi.read64(s.desc_addr + 24); w[63] = 1'b1;                   end
        9:  begin word = 3; w = 64'h0;                                                             end
        10: begin word = 4; w = 64'h0;                                                             end
        11: begin word = 5; w = env.axi.read64(s.desc_addr + 40); w[1] = 1'b1;                    end
        12: begin word = 5; w = env.axi.read64(s.desc_addr + 40); w[34] = 1'b1;                   end
        13: begin word = 6; w = env.axi.read64(s.desc_addr + 48); w[2] = 1'b1;                    end
        default: begin word = 7; w = 64'h1;                                                        end
      endcase
      env.axi.write64(s.desc_addr + 32'(word * 8), w);
      s.exp_status = STATUS_BAD_DESCRIPTOR;
      env.launch_prepared(s);
    end
    begin
      lhs_session s = session(20, 8, 4);
      env.prepare(s);
      env.axi.add_error(s.desc_addr + 32'd24, s.desc_addr + 32'd31, AXI_RESP_DECERR, 1'b1, 1'b0);
      s.exp_status = STATUS_AXI_ERROR;
      env.launch_prepared(s);
    end
    env.wait_records(1000000);
    for (int p = 0; p < NUM_PART; p++) begin
      tb_check(env.parts[p].sessions_seen == 0,
               $sformatf("SES-8: partition %0d was quiesced for a session with a bad descriptor", p));
    end
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_BAD_DESCRIPTOR] === 1'b1, "REG: BAD_DESCRIPTOR not set");
  endtask

  // SES-15: an abort near the end of a session gives exactly one record,
  // PASS with the partition free or SOFTWARE_ABORT with it held
  task run_abort_race();
    for (int i = 0; i < 6; i++) begin
      lhs_session  s = session(14, 6, 3);
      int unsigned wait_shifts;
      logic [31:0] v;
      s.abort_ok = 1'b1;
      env.launch(s);
      wait_shifts = 18 + i;
      while ((env.parts[14].shifts[0] - s.base_shifts < wait_shifts || !s.started) && s.t_record == 0) begin
        @(posedge env.parts[14].vif.clk_i);
      end
      repeat (tb_range(0, 60)) @(posedge env.sys.clk_i);
      env.sw_abort(14);
      env.wait_records(1000000);
      env.apb.rd(lhs_env::R_HELD, v);
      tb_check(v[14] == (s.seen_status == STATUS_SOFTWARE_ABORT),
               $sformatf("SES-15: record status %0d with HELD %0d", s.seen_status, v[14]));
      if (v[14]) begin
        env.sw_release(14);
        repeat (2000) @(posedge env.sys.clk_i);
      end
    end
  endtask

  // TOK-28 to TOK-30: commits in mid-traffic that raise base costs and lower
  // the budget. While a commit is pending, the port check prices sessions
  // with the lower of the two base costs against the largest budget, and
  // HELD_TOTAL is still checked against BUDGET.ACKED.
  task run_commit();
    int unsigned new_base[NUM_PART];
    int unsigned new_level;
    env.sb.strict_timing = 1'b0;
    for (int i = 0; i < 8; i++) begin
      lhs_session s = session(3 * i, tb_range(16, 40), tb_range(6, 16));
      s.target_div = DIV_MIN;
      env.launch(s);
    end
    for (int round = 0; round < 3; round++) begin
      repeat (tb_range(2000, 6000)) @(posedge env.sys.clk_i);
      for (int p = 0; p < NUM_PART; p++) begin
        new_base[p] = (round % 2 == 0) ? env.base[p] * 2 : env.base[p] / 2 + 1;
        env.apb.wr(lhs_env::R_BASE_COST + 12'(p * 4), 32'(new_base[p]));
      end
      new_level = (round == 1) ? 1023 : 300 + 100 * round;
      env.apb.wr(lhs_env::R_LEVEL_BUDGET + 12'((NUM_LEVELS - 1) * 4), 32'(new_level));
      env.tables_changing = 1'b1;
      for (int p = 0; p < NUM_PART; p++) begin
        if (new_base[p] < env.base[p]) begin
          env.base[p] = new_base[p];
        end
      end
      env.commit();
      for (int p = 0; p < NUM_PART; p++) begin
        env.base[p] = new_base[p];
      end
      env.level_budget[NUM_LEVELS - 1] = new_level;
      env.tables_changing = 1'b0;
    end
    env.wait_records(3000000);
  endtask

  // REG-13 to REG-15: a periodic timer raises its template, triggers that
  // find the partition's command still queued merge, and every record
  // matches the model. The timer is stopped in the middle of a period, so the
  // number of expiries is exact.
  task run_periodic();
    lhs_session      s;
    logic [31:0]     merged;
    longint unsigned t0;
    int unsigned     period;
    int unsigned     expiries;
    int unsigned     p;
    p        = 17;
    period   = 500;
    expiries = 8;
    s = session(p, 24, 6);
    s.target_div = 16;
    env.prepare(s);
    s.reused = 1'b1;
    env.parts[p].template = s;
    env.sys.part_clk_en[p] = 1'b1;
    env.apb.wr(lhs_env::R_TEMPLATE_CMD + 12'(p * 4), {11'h0, s.target_div, 6'h0, s.mode, 8'h0});
    env.apb.wr(lhs_env::R_TEMPLATE_ADDR + 12'(p * 4), s.desc_addr);
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period));
    t0 = env.cycle;
    while (env.cycle - t0 < longint'(expiries * period) + period / 2) begin
      @(posedge env.sys.clk_i);
    end
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'h0);
    repeat (20000) @(posedge env.sys.clk_i);
    env.drain_ring();
    while (env.parts[p].template_runs.size() != 0 || env.parts[p].running) begin
      repeat (2000) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
    env.apb.rd(lhs_env::R_TRIG_MERGED, merged);
    tb_info($sformatf("periodic: %0d records, %0d merged", env.sb.records_of[p], merged));
    tb_check(env.sb.records_of[p] + merged[15:0] == expiries,
             $sformatf("REG-13, REG-15: %0d records and %0d merged triggers, %0d expiries",
                       env.sb.records_of[p], merged[15:0], expiries));
    tb_check(env.sb.records_of[p] > 1 && merged[15:0] > 0,
             "REG-15: the periodic test saw no merge or only one session");
    env.parts[p].template = null;
  endtask

  // Every engine at once with short chains and per-pattern reseeding, so the
  // seed streams need more than the memory port gives and engines stall
  task run_all_engines();
    env.axi.lat_min = 10;
    env.axi.lat_max = 60;
    for (int p = 0; p < NUM_PART; p++) begin
      lhs_session s = session(p, tb_range(1, 4), tb_range(8, 16));
      s.reseed    = 1'b1;
      s.mask_mode = (p % 3 == 0) ? MASK_PRPG : MASK_NONE;
      s.size_arrays();
      env.launch(s);
    end
    env.wait_records(3000000);
  endtask

  // MEM-11, MEM-22: a record write that gets SLVERR consumes its slot, is
  // counted as lost and reported, and the records around it are unaffected
  task run_record_lost();
    logic [31:0] v;
    env.axi.add_error(env.ring_base + 32'(2 * RECORD_BYTES), env.ring_base + 32'(3 * RECORD_BYTES) - 1,
                      AXI_RESP_SLVERR, 1'b0, 1'b1);
    for (int i = 0; i < 5; i++) begin
      env.launch(session(2 + i, tb_range(2, 10), tb_range(2, 6)));
      env.wait_records(1000000);
    end
    tb_check(env.sb.lost.size() == 1, $sformatf("MEM-22: %0d lost records, expected 1", env.sb.lost.size()));
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_RECORD_LOST] === 1'b1, "MEM-22: RECORD_LOST not set");
  endtask

  // RST-3, SES-16, PAR-8: engine resets at random points of a session, from
  // before the quiesce to after the release. A session that was still live
  // ends with ENGINE_RESET, and its partition is held if its sequencer had
  // left IDLE. Otherwise the record is the normal one. The partition then
  // serves the next session.
  task run_reset_phases();
    for (int i = 0; i < 8; i++) begin
      lhs_session  s = session(19, 8, 4);
      logic [31:0] v;
      int unsigned delay;
      s.reset_ok = 1'b1;
      env.sb.check_loads = 1'b1;
      env.launch(s);
      delay = tb_range(0, 1200);
      repeat (delay) @(posedge env.sys.clk_i);
      env.engine_reset(19, tb_range(2, 20));
      env.wait_records(1000000);
      repeat (600) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
      tb_info($sformatf("reset after %0d cycles: status %0d, held %0d", delay, s.seen_status, v[19]));
      tb_check(v[19] == (s.seen_status == STATUS_ENGINE_RESET && s.started),
               $sformatf("SES-16, PAR-8: record status %0d with HELD %0d, quiesce request seen %0d",
                         s.seen_status, v[19], s.started));
      if (v[19]) begin
        env.sw_release(19);
        repeat (2000) @(posedge env.sys.clk_i);
      end
    end

    // Engine reset inside a capture window, after its first pulse. The
    // session that follows must see only its own windows at the ports.
    begin
      lhs_session    s  = session(19, 8, 4);
      lhs_part_model pm = env.parts[19];
      logic [31:0]   v;
      s.reset_ok = 1'b1;
      env.launch(s);
      while (!(pm.cur_sess == s && pm.session_shifted() && pm.in_window && pm.pulse_seq.len() != 0)
             && s.t_record == 0) begin
        @(posedge pm.vif.clk_i);
      end
      tb_check(s.t_record == 0, "reset_phases: the session ended before its first capture pulse");
      env.engine_reset(19, tb_range(2, 20));
      env.wait_records(1000000);
      repeat (600) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
      tb_check(s.seen_status == STATUS_ENGINE_RESET && v[19] == 1'b1,
               $sformatf("RST-3: reset in a capture window gave status %0d with HELD %0d",
                         s.seen_status, v[19]));
      env.sw_release(19);
      repeat (2000) @(posedge env.sys.clk_i);
    end

    begin
      lhs_session s = session(19, 8, 4);
      env.launch(s);
      env.wait_records(1000000);
    end
  endtask

  // TOK-20, TOK-21: with a small ramp step, sessions start and raise in
  // small increments at the partition ports
  task run_ramp();
    env.ramp_step = 30;
    for (int i = 0; i < 6; i++) begin
      env.base[1 + 3 * i] = 20 + i;
    end
    env.program_all();
    env.ramp_check = 1'b1;
    for (int i = 0; i < 6; i++) begin
      lhs_session s = session(1 + 3 * i, tb_range(20, 40), tb_range(4, 8));
      s.target_div = DIV_MIN;
      env.launch(s);
    end
    env.wait_records(3000000);
  endtask

  // Members of one group queued together never run together
  task run_cgroup();
    env.cgroup[0] = 24'h00_0f0f;
    env.cgroup[1] = 24'h0f_0000;
    env.program_all();
    for (int i = 0; i < 10; i++) begin
      int unsigned p = (i < 8) ? ((i < 4) ? i : i + 4) : 8 + i;
      lhs_session s = session(p, tb_range(4, 12), tb_range(2, 8));
      env.launch(s);
    end
    env.wait_records(3000000);
  endtask

  task check_held(int unsigned p, bit want);
    logic [31:0] v;
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[p] === want, $sformatf("SES: HELD bit of partition %0d is %b, expected %b", p, v[p], want));
    if (want) begin
      tb_check(env.parts[p].vif.clamp === 1'b1 && env.parts[p].vif.part_reset === 1'b1
               && env.parts[p].vif.quiesce_req === 1'b1,
               $sformatf("SES: held partition %0d not quiesced, clamped and in reset", p));
    end
  endtask

endclass

// ===========================================================================
// Granted tokens against the budget with many sessions waiting
// ===========================================================================

class lhs_test_util extends lhs_test_base;

  // Fourteen partitions keep six sessions running and six or more waiting
  localparam int unsigned UTIL_PARTS = 14;

  int unsigned window;

  function new(lhs_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("WINDOW=%d", window)) begin
      window = 200000;
    end
    if (env.watchdog_cycles < 2 * window + 200000) begin
      env.watchdog_cycles = 2 * window + 200000;
    end
  endfunction

  // Keeps at least six eligible commands queued on distinct idle partitions
  // and averages HELD_TOTAL over the window.
  virtual task run();
    real             sum;
    int unsigned     samples;
    longint unsigned start;
    int unsigned     next_part;
    setup();
    env.sb.check_loads = 1'b0;
    sum       = 0.0;
    samples   = 0;
    next_part = 0;
    start     = env.cycle;
    while (env.cycle - start < window + 20000) begin
      logic [31:0] qs;
      int unsigned held;
      env.apb.rd(lhs_env::R_QUEUE_STATUS, qs);
      if (qs[4:0] < 8) begin
        for (int k = 0; k < UTIL_PARTS; k++) begin
          int unsigned p = (next_part + k) % UTIL_PARTS;
          if (env.sb.pending[p].size() == 0) begin
            lhs_session s = plain_session(p, tb_range(40, 120), tb_range(8, 24), DIV_MIN, CAPTURE_FULL);
            env.launch(s);
            next_part = p + 1;
            break;
          end
        end
      end
      env.read_held_total(held);
      if (env.cycle - start > 20000) begin
        sum += real'(held) / real'(env.budget_of(env.pwr.level_acked));
        samples++;
      end
      env.drain_ring();
    end
    tb_info($sformatf("utilization: %0.3f of the budget over %0d samples", sum / samples, samples));
    tb_check(samples > 0 && sum / samples >= 0.85,
             $sformatf("target: granted tokens average %0.3f of the budget, at least 0.85 required",
                       sum / samples));
    env.wait_records(2000000);
  endtask

endclass

// ===========================================================================
// Register access rules, queue and shadow tables
// ===========================================================================

class lhs_test_regs extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  task expect_err(logic [11:0] addr, bit write, logic [31:0] data, string rule);
    logic [31:0] v;
    bit          err;
    if (write) begin
      env.apb.write(addr, data, err);
    end else begin
      env.apb.read(addr, v, err);
      tb_check(v === 32'h0, $sformatf("%s: refused read of 0x%03h returned %08h", rule, addr, v));
    end
    tb_check(err === 1'b1, $sformatf("%s: access to 0x%03h not refused", rule, addr));
  endtask

  function logic [31:0] push_word(int unsigned part, int unsigned mode, int unsigned div);
    return {11'h0, 5'(div), 6'h0, 2'(mode), 3'h0, 5'(part)};
  endfunction

  virtual task run();
    logic [31:0] v;
    bit          err;

    env.keep_clocks('0);

    // REG-21 at power-up
    env.check_reset_values("after power-up");

    // REG-4: unmapped, RO writes, bad pushes
    expect_err(12'h134, 1'b0, 0, "REG-4 unmapped");
    expect_err(12'h7fc, 1'b1, 32'h1, "REG-4 unmapped");
    expect_err(lhs_env::R_ID, 1'b1, 32'h1, "REG-4 RO write");
    expect_err(lhs_env::R_HELD_TOTAL, 1'b1, 32'h1, "REG-4 RO write");
    expect_err(lhs_env::R_CMD_PUSH, 1'b1, push_word(24, 0, 8), "REG-4 push PART 24");
    expect_err(lhs_env::R_CMD_PUSH, 1'b1, push_word(3, 0, 3), "REG-4 push DIV 3");
    expect_err(lhs_env::R_CMD_PUSH, 1'b1, push_word(3, 0, 17), "REG-4 push DIV 17");
    expect_err(lhs_env::R_ABORT, 1'b1, 32'd30, "REG-4 ABORT PART 30");
    expect_err(lhs_env::R_RELEASE, 1'b1, 32'd24, "REG-4 RELEASE PART 24");
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_PUSH_REFUSED] === 1'b1, "REG-9: PUSH_REFUSED not set by a refused push");
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'(1 << lhs_env::IRQ_PUSH_REFUSED));
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_PUSH_REFUSED] === 1'b0, "REG-7: PUSH_REFUSED not cleared by writing 1");

    // REG-5: WO reads as zero with OKAY
    env.apb.read(lhs_env::R_CMD_PUSH, v, err);
    tb_check(!err && v === 32'h0, "REG-5: read of CMD_PUSH not zero with OKAY");

    // REG-6: byte strobes on an RW register
    env.apb.wr(lhs_env::R_WAIT_BOUND, 32'h0012_3456);
    strobe_write(lhs_env::R_WAIT_BOUND, 32'h00ab_cdef, 4'b0010);
    env.apb.rd(lhs_env::R_WAIT_BOUND, v);
    tb_check(v === 32'h0012_cd56, $sformatf("REG-6: WAIT_BOUND %08h after a one-lane write", v));

    // REG-10, REG-4: sixteen pushes fill the queue, the seventeenth is refused
    env.apb.wr(lhs_env::R_CMD_ADDR, 32'h2000_0000);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      env.apb.wr(lhs_env::R_CMD_PUSH, push_word(i % NUM_PART, 0, 8));
    end
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[4:0] == 5'd16 && v[8] && !v[9], $sformatf("REG-10: QUEUE_STATUS %08h with 16 entries", v));
    env.apb.rd(lhs_env::R_STATUS, v);
    tb_check(v[5] && !v[6] && v[12:8] == 5'd16, $sformatf("STATUS %08h with a full queue", v));
    expect_err(lhs_env::R_CMD_PUSH, 1'b1, push_word(20, 0, 8), "REG-4 push to a full queue");

    // REG-11: cancel removes every entry of a partition
    env.apb.wr(lhs_env::R_CMD_CANCEL, 32'd3);
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[4:0] == 5'd15, $sformatf("REG-11: %0d entries after cancelling partition 3", v[4:0]));
    env.apb.wr(lhs_env::R_CMD_CANCEL, 32'd23);
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[4:0] == 5'd15, "REG-11: a cancel with nothing queued changed the queue");
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      env.apb.wr(lhs_env::R_CMD_CANCEL, 32'(i));
    end
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[9] === 1'b1, "REG-11: queue not empty after cancelling every partition");

    // REG-18, REG-19: shadow writes take effect at the commit
    env.apb.wr(lhs_env::R_BASE_COST + 12'd8, 32'd123);
    env.apb.rd(lhs_env::R_BASE_COST + 12'd8 + lhs_env::R_IN_FORCE, v);
    tb_check(v === 32'h40, $sformatf("REG-18: in-force base cost %0d before the commit", v));
    env.apb.rd(lhs_env::R_BASE_COST + 12'd8, v);
    tb_check(v === 32'd123, "REG-18: shadow base cost not read back");
    env.commit();
    env.apb.rd(lhs_env::R_BASE_COST + 12'd8 + lhs_env::R_IN_FORCE, v);
    tb_check(v === 32'd123, $sformatf("REG-18: in-force base cost %0d after the commit", v));

    // TAP-6 lock: refused APB write sets nothing (REG-9)
    env.tap.tlr();
    env.tap.to_idle();
  endtask

  task strobe_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    env.apb.vif.psel    <= 1'b1;
    env.apb.vif.penable <= 1'b0;
    env.apb.vif.pwrite  <= 1'b1;
    env.apb.vif.paddr   <= addr;
    env.apb.vif.pwdata  <= data;
    env.apb.vif.pstrb   <= strb;
    @(posedge env.apb.vif.clk_i);
    env.apb.vif.penable <= 1'b1;
    do begin
      @(posedge env.apb.vif.clk_i);
    end while (env.apb.vif.pready !== 1'b1);
    env.apb.idle();
  endtask

endclass

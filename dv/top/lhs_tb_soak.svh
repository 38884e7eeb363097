// =============================================================================
// lhs_tb_soak.svh
// Long random soak of the whole top
// =============================================================================

// LOS tests
`include "lhs_tb_tests_los.svh"

// How an abort or reset should leave a partition: held, idle, or either
typedef enum int {
  HOLD_NO     = 0,
  HOLD_YES    = 1,
  HOLD_EITHER = 2
} lhs_hold_e;

class lhs_test_soak extends lhs_test_mem;

  localparam int unsigned IRQ_TRIGGER_DROPPED = 7;

  // ===========================================================================
  // Run shape
  // ===========================================================================

  int unsigned         soak_cycles;
  int unsigned         run_seed;
  logic [NUM_PART-1:0] play;
  int unsigned         play_parts[$];
  int unsigned         max_live;
  std::semaphore       bus;
  bit                  epoch_on;
  int unsigned         epoch;
  int unsigned         reset_gen;
  int unsigned         held_tasks;

  // ===========================================================================
  // Partition bookkeeping
  // ===========================================================================

  bit                  held_busy[NUM_PART];
  bit                  exclusive[NUM_PART];
  int                  periodic_part;
  int unsigned         seen_at_push[int];
  lhs_hold_e           hold_want[int];
  bit                  quiesce_special[int];
  bit                  bad_desc[int];
  int unsigned         done_seen;
  int unsigned         lost_seen;

  // ===========================================================================
  // Epoch expectations
  // ===========================================================================

  bit                  ep_done;
  bit                  ep_fail;
  bit                  ep_bad_desc;
  bit                  ep_timeout;
  bit                  ep_lost;
  bit                  ep_refused;
  bit                  ep_unfundable_possible;
  bit                  ep_engine_reset;
  bit                  ep_link_down;
  bit                  ep_invalid;
  int unsigned         ep_read_errors;
  int unsigned         ep_merged;
  int unsigned         ep_dropped;
  bit                  ep_trigger_dropped;
  int unsigned         periodic_expiries;
  bit                  periodic_loose;
  int unsigned         periodic_runs_base;

  // ===========================================================================
  // Feature counts
  // ===========================================================================

  int unsigned         n_sessions;
  int unsigned         n_mem_sessions;
  int unsigned         n_los;
  int unsigned         n_los_refused;
  int unsigned         n_memories;
  int unsigned         n_mode[NUM_MODES];
  int unsigned         n_mask[3];
  int unsigned         n_reseed;
  int unsigned         n_flush;
  int unsigned         n_broken;
  int unsigned         n_x;
  int unsigned         n_corrupt;
  int unsigned         n_double;
  int unsigned         n_long;
  int unsigned         n_status[9];
  int unsigned         n_bad_desc;
  int unsigned         n_read_err;
  int unsigned         n_write_err;
  int unsigned         n_timeout;
  int unsigned         n_periodic;
  int unsigned         n_periodic_runs;
  int unsigned         n_cuts;
  int unsigned         n_cuts_oldest;
  int unsigned         n_raises;
  int unsigned         n_commits;
  int unsigned         n_aborts;
  int unsigned         n_eng_resets;
  int unsigned         n_idle_resets;
  int unsigned         n_por_resets;
  int unsigned         n_por_alone;
  int unsigned         n_central;
  int unsigned         n_tap_access;
  int unsigned         n_tap_resets;
  int unsigned         n_ring_full;
  int unsigned         n_ring_holds;
  int unsigned         n_refused;
  int unsigned         n_releases;
  int unsigned         n_held_checks;
  int unsigned         n_irq_checks;

  function new(lhs_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("SOAK_CYCLES=%d", soak_cycles)) begin
      soak_cycles = 100000;
    end
    if (!$value$plusargs("seed=%d", run_seed)) begin
      run_seed = 0;
    end
    if (env.watchdog_cycles < soak_cycles + 1500000) begin
      env.watchdog_cycles = soak_cycles + 1500000;
    end
    bus           = new(1);
    periodic_part = -1;
  endfunction

  // ===========================================================================
  // Top
  // ===========================================================================

  virtual task run();
    longint unsigned stop_at;
    bit              central;
    start_trace();
    choose_play();
    random_tables();
    env.ring_size        = ring_size_pick();
    env.sb.strict_timing = 1'b0;
    soak_setup();
    clear_causes();
    stop_at = env.cycle + soak_cycles;
    while (env.cycle < stop_at) begin
      central = tb_chance(30) && env.cycle + 20000 < stop_at;
      run_epoch(central);
    end
    if (central) begin
      run_epoch(1'b0);
    end
    report();
  endtask

  // Sequencing outputs of one partition, printed at every change for
  // +SOAK_TRACE=p. The random state is kept, so a traced run draws the same
  // stimulus as the run it repeats.
  task start_trace();
    std::process self = std::process::self();
    string       state;
    int unsigned p;
    if (!$value$plusargs("SOAK_TRACE=%d", p) || p >= NUM_PART) begin
      return;
    end
    state = self.get_randstate();
    fork
      trace(p);
    join_none
    self.set_randstate(state);
  endtask

  task trace(int unsigned p);
    logic [6:0]  now;
    logic [6:0]  last;
    last = 'x;
    forever begin
      @(posedge env.parts[p].vif.clk_i);
      now = {env.sys.part_por_n[p], env.sys.part_rst_n[p], env.parts[p].vif.quiesce_req,
             env.parts[p].vif.quiesce_ack, env.parts[p].vif.clamp, env.parts[p].vif.part_reset,
             env.parts[p].vif.scan_en};
      if (now !== last) begin
        tb_info($sformatf("trace %0d: por %b rst %b req %b ack %b clamp %b reset %b scan %b", p, now[6], now[5],
                          now[4], now[3], now[2], now[1], now[0]));
      end
      if ($test$plusargs("SOAK_TRACE_SHIFT") && (|env.parts[p].vif.shift_en || env.parts[p].vif.capture_full
                                                 || env.parts[p].vif.capture_half)) begin
        tb_info($sformatf("trace %0d: shift %04h capture %b%b in %016h", p, env.parts[p].vif.shift_en,
                          env.parts[p].vif.capture_full, env.parts[p].vif.capture_half,
                          env.parts[p].vif.chain_in[63:0]));
      end
      last = now;
    end
  endtask

  // Partitions with running clocks, 8 to 14 of the 24, so the run stays short
  function void choose_play();
    int unsigned n = tb_range(8, 14);
    play = '0;
    while ($countones(play) < n) begin
      play[tb_range(0, NUM_PART - 1)] = 1'b1;
    end
    play_parts.delete();
    for (int p = 0; p < NUM_PART; p++) begin
      if (play[p]) begin
        play_parts.push_back(p);
      end
    end
    max_live = tb_range(3, 9);
    tb_info($sformatf("soak: seed %0d, %0d partitions in play (%06h), up to %0d sessions, %0d cycles", run_seed,
                      n, play, max_live, soak_cycles));
  endfunction

  function int unsigned ring_size_pick();
    int unsigned sizes[5] = '{2, 3, 4, 8, 16};
    return sizes[tb_range(0, 4)];
  endfunction

  // Registers, the top level and the clocks of the partitions in play
  task soak_setup();
    env.program_all();
    env.pwr.request(NUM_LEVELS - 1);
    env.reg_poll_enable = 1'b1;
    env.keep_clocks(play);
  endtask

  // ===========================================================================
  // Tables
  // ===========================================================================

  // Highest start cost of a play partition, where a LOS command takes its
  // own plain factor when that is above the LOC one (TOK-3)
  function int unsigned max_base();
    int unsigned m = 0;
    foreach (play_parts[i]) begin
      int unsigned c = start_price(env.base[play_parts[i]], env.factor, env.los_factor);
      if (c > m) begin
        m = c;
      end
      if (env.mbase[play_parts[i]] > m) begin
        m = env.mbase[play_parts[i]];
      end
    end
    return m;
  endfunction

  static function int unsigned start_price(int unsigned base, int unsigned loc[NUM_MODES],
                                           int unsigned los[NUM_MODES]);
    int unsigned f = loc[TOGGLE_PLAIN];
    for (int m = 0; m < NUM_MODES; m++) begin
      if (los[m] > f) begin
        f = los[m];
      end
    end
    return lhs_ref_model::cost(base, f, DIV_MAX);
  endfunction

  // Level 0 lies below most prices at divider 16, the top level above all
  function void random_tables();
    foreach (play_parts[i]) begin
      env.base[play_parts[i]]  = tb_range(10, 90);
      env.mbase[play_parts[i]] = tb_range(10, 90);
    end
    env.factor[TOGGLE_PLAIN] = 8;
    for (int m = 1; m < NUM_MODES; m++) begin
      env.factor[m] = tb_range(1, 8);
    end
    for (int m = 0; m < NUM_MODES; m++) begin
      env.los_factor[m] = env.factor[m] + tb_range(0, 4);
    end
    env.level_budget[0] = tb_range(0, 60);
    for (int l = 1; l < NUM_LEVELS - 1; l++) begin
      env.level_budget[l] = tb_range(100, 900);
    end
    env.level_budget[NUM_LEVELS - 1] = tb_range(700, 1023);
    env.cap       = tb_chance(70) ? 1023 : tb_range(500, 1023);
    env.ramp_step = tb_chance(50) ? 1023 : tb_range(max_base(), 400);
  endfunction

  function void random_epoch_knobs();
    int unsigned bounds[4] = '{3000, 8000, 30000, 200000};
    int unsigned groups;
    env.wait_bound = bounds[tb_range(0, 3)];
    foreach (env.cgroup[g]) begin
      env.cgroup[g] = '0;
    end
    groups = tb_range(0, 3);
    for (int g = 0; g < groups; g++) begin
      int unsigned members = tb_range(2, 4);
      for (int k = 0; k < members; k++) begin
        env.cgroup[g][play_parts[tb_range(0, play_parts.size() - 1)]] = 1'b1;
      end
    end
    env.axi.lat_min      = tb_range(2, 10);
    env.axi.lat_max      = env.axi.lat_min + tb_range(10, 100);
    env.axi.ar_ready_pct = tb_range(30, 90);
    env.axi.aw_ready_pct = tb_range(30, 90);
    env.axi.w_ready_pct  = tb_range(30, 90);
    env.ras.ready_pct    = tb_range(20, 90);
    max_live             = tb_range(4, 10);
  endfunction

  // ===========================================================================
  // Epochs
  // ===========================================================================

  // An epoch runs every stimulus thread at once and ends either quiet, with
  // every record drained and the sticky causes compared exactly, or with a
  // central reset in mid-traffic.
  task run_epoch(bit central);
    longint unsigned length = tb_range(10000, 30000);
    longint unsigned end_at;
    bit              periodic;

    epoch++;
    random_epoch_knobs();
    bus.get(1);
    for (int g = 0; g < NUM_CGROUPS; g++) begin
      env.apb.wr(lhs_env::R_CGROUP + 12'(g * 4), 32'(env.cgroup[g]));
    end
    env.apb.wr(lhs_env::R_WAIT_BOUND, 32'(env.wait_bound));
    bus.put(1);
    periodic = !central && tb_chance(40);
    tb_info($sformatf("soak: epoch %0d, %0d cycles, %s end, periodic %0d, wait bound %0d, groups %06h %06h %06h",
                      epoch, length, central ? "central reset" : "quiet", periodic, env.wait_bound, env.cgroup[0],
                      env.cgroup[1], env.cgroup[2]));

    end_at   = env.cycle + length;
    epoch_on = 1'b1;
    fork
      begin
        while (env.cycle < end_at) begin
          @(posedge env.sys.clk_i);
        end
        epoch_on = 1'b0;
      end
      launcher();
      power_controller();
      software();
      disturber();
      committer();
      debugger();
      if (periodic) begin
        periodic_timer(length);
      end
    join

    if (central) begin
      end_central();
    end else begin
      end_quiet();
    end
  endtask

  // Waits a random number of cycles, false once the epoch has ended
  task pace(int unsigned lo, int unsigned hi, output bit go);
    int unsigned n = tb_range(lo, hi);
    for (int i = 0; i < n && epoch_on; i++) begin
      @(posedge env.sys.clk_i);
    end
    go = epoch_on;
  endtask

  // ===========================================================================
  // Sessions
  // ===========================================================================

  function bit free_part(int unsigned p);
    return env.sb.pending[p].size() == 0 && !held_busy[p] && !exclusive[p] && int'(p) != periodic_part;
  endfunction

  // One session in four is a memory session of up to three small memories
  function lhs_session new_session(int unsigned p);
    lhs_session  s = new();
    int unsigned shape = tb_range(0, 19);
    if (tb_chance(25)) begin
      return random_mem_session(p, 3, 4);
    end
    if (shape < 12) begin
      s.max_len      = 24;
      s.max_patterns = 12;
    end else if (shape < 16) begin
      s.max_len      = 64;
      s.max_patterns = 6;
    end else if (shape < 18) begin
      s.max_len      = 8;
      s.max_patterns = 40;
    end else begin
      s.max_len      = 300;
      s.max_patterns = 2;
    end
    if (!s.randomize() with { part == p; }) begin
      tb_error("session randomization failed");
    end
    if (tb_chance(35)) begin
      s.set_launch(LAUNCH_LOS);
    end
    if (tb_chance(10)) begin
      s.corrupt_window = tb_range(0, s.num_windows() - 1);
    end
    if (s.flush && tb_chance(30)) begin
      s.broken_chain = tb_range(0, NUM_CHAINS - 1);
    end
    return s;
  endfunction

  function void count_session(lhs_session s);
    n_sessions++;
    if (s.is_memory()) begin
      n_mem_sessions++;
      n_memories += s.mdesc.count;
      return;
    end
    n_mode[s.mode]++;
    n_los    += s.is_los();
    n_mask[s.mask_mode]++;
    n_reseed += s.reseed;
    n_flush  += s.flush;
    n_broken += (s.broken_chain >= 0);
    n_x      += s.x_enable;
    n_corrupt += (s.corrupt_window >= 0);
    n_long   += (s.chain_len > 64);
  endfunction

  // Pushes sessions onto free partitions. Some sessions carry a bad
  // descriptor, a read error or a partition that does not acknowledge its
  // quiesce request, and a few pushes are ones the registers must refuse.
  task launcher();
    bit go;
    forever begin
      int unsigned free[$];
      int unsigned p;
      int unsigned kind;
      lhs_session  s;
      s = null;
      free.delete();
      pace(100, 1200, go);
      if (!go) begin
        break;
      end
      bus.get(1);
      if (tb_chance(3)) begin
        refused_push();
        bus.put(1);
        continue;
      end
      if (env.sb.outstanding() >= max_live) begin
        bus.put(1);
        continue;
      end
      foreach (play_parts[i]) begin
        if (free_part(play_parts[i])) begin
          free.push_back(play_parts[i]);
        end
      end

      // A second session queued behind the one of a partition
      if (free.size() == 0 || tb_chance(15)) begin
        foreach (play_parts[i]) begin
          int unsigned q = play_parts[i];
          if (env.sb.pending[q].size() == 1 && !exclusive[q] && !held_busy[q] && int'(q) != periodic_part
              && !env.sb.pending[q][0].abort_ok && !env.sb.pending[q][0].reset_ok) begin
            s = new_session(q);
            exclusive[q] = 1'b1;
            n_double++;
            break;
          end
        end
        if (s == null) begin
          bus.put(1);
          continue;
        end
        count_session(s);
        env.launch(s);
        bus.put(1);
        continue;
      end

      p    = free[tb_range(0, free.size() - 1)];
      s    = new_session(p);
      kind = tb_range(0, 99);
      if (kind < 4) begin
        launch_bad_desc(s);
      end else if (kind < 10) begin
        launch_read_error(s);
      end else if (kind < 13) begin
        launch_quiesce_fault(s);
      end else begin
        count_session(s);
        env.launch(s);
      end
      bus.put(1);
    end
  endtask

  // REG-4, REG-9: partition 24 or more, or a divider outside 4 to 16
  task refused_push();
    logic [31:0] word;
    bit          err;
    case (tb_range(0, 2))
      0:       word = {11'h0, 5'd8, 6'h0, 2'd0, 3'h0, 5'(tb_range(NUM_PART, 31))};
      1:       word = {11'h0, 5'(tb_range(0, DIV_MIN - 1)), 6'h0, 2'd0, 3'h0, 5'(play_parts[0])};
      default: word = {11'h0, 5'(tb_range(DIV_MAX + 1, 31)), 6'h0, 2'd1, 3'h0, 5'(play_parts[0])};
    endcase
    env.apb.write(lhs_env::R_CMD_PUSH, word, err);
    tb_check(err, $sformatf("REG-4: push %08h not refused", word));
    ep_refused = 1'b1;
    n_refused++;
  endtask

  // SES-8: a descriptor that fails one check of section 7.3
  task launch_bad_desc(lhs_session s);
    logic [63:0] w;
    int unsigned word;
    if (s.is_memory()) begin
      s.mdesc.make_violation(lhs_mdesc_violation_e'(tb_range(1, MDV_LAST)), tb_range(0, s.mdesc.count - 1));
      env.prepare(s);
      exclusive[s.part]   = 1'b1;
      bad_desc[s.id]      = 1'b1;
      seen_at_push[s.id]  = env.parts[s.part].sessions_seen;
      n_bad_desc++;
      count_session(s);
      env.launch_prepared(s);
      return;
    end
    if (tb_chance(20)) begin
      s.set_launch(LAUNCH_LOS);
      s.order = CAPTURE_HALF_FULL;
      env.prepare(s);
      exclusive[s.part]   = 1'b1;
      bad_desc[s.id]      = 1'b1;
      seen_at_push[s.id]  = env.parts[s.part].sessions_seen;
      n_bad_desc++;
      n_los_refused++;
      count_session(s);
      env.launch_prepared(s);
      return;
    end
    env.prepare(s);
    case (tb_range(0, 4))
      0:       begin word = 0; w = env.axi.read64(s.desc_addr); w[15:0] = 16'h1234;  end
      1:       begin word = 0; w = env.axi.read64(s.desc_addr); w[26:16] = '0;       end
      2:       begin word = 1; w = env.axi.read64(s.desc_addr + 8); w[63] = 1'b1;   end
      3:       begin word = 2; w = 64'h0;                                             end
      default: begin word = 7; w = tb_rand64() | 64'h1;                               end
    endcase
    env.axi.write64(s.desc_addr + 32'(word * 8), w);
    s.exp_status = STATUS_BAD_DESCRIPTOR;
    exclusive[s.part]   = 1'b1;
    bad_desc[s.id]      = 1'b1;
    seen_at_push[s.id]  = env.parts[s.part].sessions_seen;
    n_bad_desc++;
    count_session(s);
    env.launch_prepared(s);
  endtask

  // SES-8, SES-14: an error response on one word of the descriptor or of a
  // stream aborts the session with AXI_ERROR
  task launch_read_error(lhs_session s);
    logic [AXI_ADDR_W-1:0] a;
    logic [1:0]            resp;
    int unsigned           which;
    env.prepare(s);
    resp  = tb_chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    which = tb_range(0, 3);
    if (s.is_memory()) begin
      a = s.desc_addr + 32'(tb_range(0, s.mdesc_words.size() - 1) * 8);
    end else if (which == 1 && s.reseed) begin
      a = s.seed_addr + 32'(tb_range(0, s.seeds.size() - 1) * 8);
    end else if (which == 2 && s.mask_mode == MASK_MEMORY) begin
      a = s.mask_addr + 32'(tb_range(0, s.masks.size() * MASK_BEATS - 1) * 8);
    end else if (which == 3) begin
      a = s.desc_addr + 32'(tb_range(0, DESC_WORDS - 1) * 8);
    end else begin
      a = s.expect_addr + 32'(tb_range(0, s.expected.size() - 1) * 8);
    end
    env.axi.add_error(a, a + 32'd7, resp, 1'b1, 1'b0);
    tb_info($sformatf("soak: read error %0d at %08h for session %0d (descriptor %08h, seeds %08h, masks %08h, expected %08h)",
                      resp, a, s.id, s.desc_addr, s.seed_addr, s.mask_addr, s.expect_addr));
    s.exp_status = STATUS_AXI_ERROR;
    exclusive[s.part] = 1'b1;
    n_read_err++;
    count_session(s);
    env.launch_prepared(s);
  endtask

  // PAR-4: no acknowledge, or one after the 16-bit timeout
  task launch_quiesce_fault(lhs_session s);
    tb_info($sformatf("soak: partition %0d will not acknowledge its quiesce request in time", s.part));
    env.prepare(s);
    env.parts[s.part].qack_mode = tb_chance(50) ? QACK_NEVER : QACK_LATE;
    env.parts[s.part].qack_late = 70000;
    s.want_status               = STATUS_QUIESCE_TIMEOUT;
    s.exp_status                = STATUS_QUIESCE_TIMEOUT;
    exclusive[s.part]           = 1'b1;
    quiesce_special[s.id]       = 1'b1;
    n_timeout++;
    count_session(s);
    env.launch_prepared(s);
  endtask

  // ===========================================================================
  // Power controller
  // ===========================================================================

  // Raises and cuts at random times. Two in five requests go to level 0,
  // which lies below the divider-16 price of most sessions.
  task power_controller();
    bit go;
    forever begin
      int unsigned        pick;
      logic [LEVEL_W-1:0] level;
      int unsigned        budget;
      int unsigned        now;
      pace(200, 2500, go);
      if (!go) begin
        break;
      end
      pick  = tb_range(0, 99);
      level = (pick < 40) ? 0 : (pick < 55) ? LEVEL_W'(tb_range(1, NUM_LEVELS - 2)) : LEVEL_W'(NUM_LEVELS - 1);
      budget = env.budget_of(level);
      now    = env.budget_of(env.pwr.level_acked);
      if (budget < now) begin
        n_cuts++;
        if (below_oldest(budget)) begin
          n_cuts_oldest++;
        end
      end else begin
        n_raises++;
      end
      if (budget < max_base()) begin
        ep_unfundable_possible = 1'b1;
      end
      env.pwr.request(level);
    end
  endtask

  // The oldest session at the partition ports costs more at divider 16
  function bit below_oldest(int unsigned budget);
    lhs_session oldest;
    foreach (play_parts[i]) begin
      lhs_session s = env.parts[play_parts[i]].cur_sess;
      if (s != null && s.started && !s.ended && (oldest == null || s.t_push < oldest.t_push)) begin
        oldest = s;
      end
    end
    return oldest != null && env.session_cost(oldest, DIV_MAX) > budget;
  endfunction

  // ===========================================================================
  // Software service
  // ===========================================================================

  // Drains the ring, sometimes only after a long hold so that it fills, and
  // checks the registers that must agree with the records read so far
  task software();
    bit go;
    forever begin
      pace(200, 1500, go);
      if (!go) begin
        break;
      end
      if (tb_chance(8)) begin
        n_ring_holds++;
        pace(3000, 15000, go);
      end
      bus.get(1);
      drain();
      check_live_registers();
      bus.put(1);
    end
  endtask

  // Ring service with the bookkeeping of every newly checked record. A
  // lost record's write is not one that the specification counts as
  // written, so a drain with a lost record sets no expectation of its own.
  task drain();
    logic [31:0] head;
    int unsigned lost_before = env.sb.lost.size();
    int unsigned done_before = done_seen;
    bit          clean;
    env.read_ring_head(head);
    if ((int'(head) + 1) % env.ring_size == env.ring_tail) begin
      n_ring_full++;
    end
    env.drain_ring();
    clean = env.sb.lost.size() == lost_before;
    if (env.sb.done.size() - done_before > env.sb.lost.size() - lost_before) begin
      ep_done = 1'b1;
    end
    while (done_seen < env.sb.done.size()) begin
      note_record(env.sb.done[done_seen], clean);
      done_seen++;
    end

    // MEM-22: a lost record's slot is written again on the next lap, so its
    // error range goes once the record has been read
    if (env.sb.lost.size() != lost_seen) begin
      lost_seen = env.sb.lost.size();
      ep_lost   = 1'b1;
      for (int i = env.axi.errs.size() - 1; i >= 0; i--) begin
        if (env.axi.errs[i].on_write) begin
          env.axi.errs.delete(i);
        end
      end
    end

    // A record write error on a later slot, now and then
    if (tb_chance(4)) begin
      logic [31:0] a = env.ring_base + 32'(((env.ring_tail + tb_range(0, env.ring_size - 1)) % env.ring_size)
                                           * RECORD_BYTES);
      env.axi.add_error(a, a + 32'(RECORD_BYTES - 1), tb_chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR,
                        1'b0, 1'b1);
      n_write_err++;
    end
  endtask

  task note_record(lhs_session s, bit clean);
    status_e     st = s.seen_status;
    int unsigned p  = s.part;
    tb_info($sformatf("soak: record of session %0d on partition %0d, status %0d", s.id, p, st));
    if (int'(st) < 9) begin
      n_status[st]++;
    end
    if (int'(p) == periodic_part) begin
      n_periodic_runs++;
    end
    if (st != STATUS_PASS && clean) begin
      ep_fail = 1'b1;
    end
    case (st)
      STATUS_BAD_DESCRIPTOR:  ep_bad_desc     = 1'b1;
      STATUS_QUIESCE_TIMEOUT: ep_timeout      = 1'b1;
      STATUS_ENGINE_RESET:    ep_engine_reset = 1'b1;
      STATUS_INVALID_STATE:   ep_invalid      = 1'b1;
      default: ;
    endcase

    // SES-8: the partition was never quiesced for a bad descriptor
    if (bad_desc.exists(s.id)) begin
      tb_check(env.parts[p].sessions_seen == seen_at_push[s.id],
               $sformatf("SES-8: partition %0d was quiesced for session %0d with a bad descriptor", p, s.id));
      bad_desc.delete(s.id);
      exclusive[p] = 1'b0;
      return;
    end

    // Engine reset while the partition was held by the session, yet a
    // normal record
    if (hold_want.exists(s.id) && hold_want[s.id] == HOLD_YES && st inside {STATUS_PASS, STATUS_FAIL}) begin
      tb_error($sformatf("RST-3: session %0d on partition %0d was live in its sequencer at the engine reset, record status %0d",
                         s.id, p, st));
    end

    if (st inside {STATUS_PASS, STATUS_FAIL}) begin
      hold_want.delete(s.id);
      if (!held_busy[p] && int'(p) != periodic_part) begin
        exclusive[p] = 1'b0;
      end
      return;
    end

    // Every other end leaves the partition held or idle (SES-11, SES-13,
    // SES-16, PAR-4, PAR-8)
    begin
      lhs_hold_e   want;
      bit          special;
      int unsigned gen;
      if (hold_want.exists(s.id) && st == STATUS_ENGINE_RESET) begin
        want = hold_want[s.id];
      end else if (st inside {STATUS_QUIESCE_TIMEOUT, STATUS_INVALID_STATE}) begin
        want = HOLD_YES;
      end else begin
        want = s.started ? HOLD_YES : HOLD_NO;
      end
      special = quiesce_special.exists(s.id);
      gen     = reset_gen;
      hold_want.delete(s.id);
      quiesce_special.delete(s.id);
      held_busy[p] = 1'b1;
      held_tasks++;

      // The arguments are read when the new process starts, so they are
      // taken from variables that nothing changes afterwards
      fork
        manage_held(s, want, special, gen);
      join_none
    end
  endtask

  // Checks HELD and the partition outputs after an abort, then releases
  task manage_held(lhs_session s, lhs_hold_e want, bit special, int unsigned gen);
    int unsigned p = s.part;
    logic [31:0] v;
    bit          held;
    bit          ok;
    int unsigned n;

    held = 1'b0;
    if (want == HOLD_YES) begin
      for (n = 0; n < 200; n++) begin
        repeat (200) @(posedge env.sys.clk_i);
        read_held(gen, v, ok);
        if (!ok) begin
          held_done(p, special, gen);
          return;
        end
        if (v[p]) begin
          break;
        end
      end
      held = v[p];
      n_held_checks++;
      tb_check(held, $sformatf("SES-11: partition %0d not held after session %0d ended with status %0d", p, s.id,
                               s.seen_status));
      if (held) begin
        tb_check(env.parts[p].vif.clamp === 1'b1 && env.parts[p].vif.part_reset === 1'b1
                 && env.parts[p].vif.quiesce_req === 1'b1,
                 $sformatf("PAR-6: held partition %0d not quiesced, clamped and in reset", p));
      end
    end else begin
      repeat (3000) @(posedge env.sys.clk_i);
      read_held(gen, v, ok);
      if (!ok) begin
        held_done(p, special, gen);
        return;
      end
      held = v[p];
      if (want == HOLD_NO) begin
        n_held_checks++;
        tb_check(!held, $sformatf("SES-13: partition %0d held after session %0d ended with status %0d before its start",
                                  p, s.id, s.seen_status));
        tb_check(env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0,
                 $sformatf("PAR-8: partition %0d of session %0d left clamped or quiesced", p, s.id));
      end
    end

    if (held) begin
      repeat (tb_range(0, 4000)) @(posedge env.sys.clk_i);
      if (gen != reset_gen) begin
        held_done(p, special, gen);
        return;
      end
      bus.get(1);
      if (gen == reset_gen) begin
        env.sw_release(p);
        n_releases++;
      end
      bus.put(1);
      for (n = 0; n < 100; n++) begin
        repeat (200) @(posedge env.sys.clk_i);
        read_held(gen, v, ok);
        if (!ok) begin
          held_done(p, special, gen);
          return;
        end
        if (!v[p]) begin
          break;
        end
      end
      tb_check(!v[p], $sformatf("SES-17: partition %0d still held after RELEASE", p));

      // A session queued behind may start at once, so the outputs are
      // checked only on a partition with nothing queued
      if (env.sb.pending[p].size() == 0) begin
        for (n = 0; n < 2000 && env.parts[p].vif.quiesce_req !== 1'b0; n++) begin
          @(posedge env.sys.clk_i);
        end
        tb_check(env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0
                 && env.parts[p].vif.part_reset === 1'b0,
                 $sformatf("PAR-6: partition %0d outputs not deasserted after RELEASE", p));
      end
    end
    held_done(p, special, gen);
  endtask

  // Reads HELD. ok is false when a central reset came first.
  task read_held(int unsigned gen, output logic [31:0] v, output bit ok);
    v  = '0;
    ok = 1'b0;
    if (gen != reset_gen) begin
      return;
    end
    bus.get(1);
    if (gen == reset_gen) begin
      env.apb.rd(lhs_env::R_HELD, v);
      ok = 1'b1;
    end
    bus.put(1);
  endtask

  function void held_done(int unsigned p, bit special, int unsigned gen);
    if (gen == reset_gen) begin
      held_busy[p] = 1'b0;
      exclusive[p] = 1'b0;
      if (special) begin
        env.parts[p].qack_mode = QACK_NORMAL;
      end
    end
    held_tasks--;
  endfunction

  // Sound whatever happens in between: a row is live while its session is
  // in the partition's sequencer, QUEUE_STATUS stays within the pushes, and
  // the sticky causes of the records read so far are still set, since no
  // cause is cleared within an epoch (REG-7, REG-8)
  task check_live_registers();
    logic [31:0]         active;
    logic [31:0]         queued;
    logic [31:0]         irq;
    logic [NUM_PART-1:0] live;
    int unsigned         limit;
    live = in_sequencer();
    env.apb.rd(lhs_env::R_ACTIVE, active);
    live &= in_sequencer();
    env.apb.rd(lhs_env::R_QUEUE_STATUS, queued);
    env.apb.rd(lhs_env::R_IRQ_STATUS, irq);
    tb_check((active[NUM_PART-1:0] & live) == live,
             $sformatf("SES: ACTIVE %06h while sessions run on %06h", active[NUM_PART-1:0], live));
    limit = env.sb.outstanding() + ((periodic_part >= 0) ? 1 : 0);
    tb_check(queued[4:0] <= limit && queued[8] == (queued[4:0] == 16) && queued[9] == (queued[4:0] == 0),
             $sformatf("REG-10: QUEUE_STATUS %08h with %0d sessions outstanding", queued, limit));
    n_irq_checks++;
    tb_check(!ep_done || irq[lhs_env::IRQ_SESSION_DONE], "REG-7: SESSION_DONE clear after a record was read");
    tb_check(!ep_fail || irq[lhs_env::IRQ_SESSION_FAIL], "REG-7: SESSION_FAIL clear after a failed record was read");
    tb_check(!ep_bad_desc || irq[lhs_env::IRQ_BAD_DESCRIPTOR],
             "REG-7: BAD_DESCRIPTOR clear after a BAD_DESCRIPTOR record was read");
    tb_check(!ep_timeout || irq[lhs_env::IRQ_QUIESCE_TIMEOUT],
             "REG-7: QUIESCE_TIMEOUT clear after a QUIESCE_TIMEOUT record was read");
    tb_check(!ep_lost || irq[lhs_env::IRQ_RECORD_LOST], "REG-7: RECORD_LOST clear after a lost record was read");
    tb_check(!ep_refused || irq[lhs_env::IRQ_PUSH_REFUSED], "REG-9: PUSH_REFUSED clear after a refused push");
    repeat (2) @(posedge env.sys.clk_i);
    if ((irq[7:0] & 8'hff) != 0) begin
      tb_check(env.ras.vif.irq === 1'b1, $sformatf("REG-8: irq_o low with IRQ_STATUS %02h enabled", irq[7:0]));
    end
  endtask

  // Partitions whose undisturbed session has started and not ended
  function logic [NUM_PART-1:0] in_sequencer();
    logic [NUM_PART-1:0] live = '0;
    foreach (play_parts[i]) begin
      int unsigned p = play_parts[i];
      if (env.sb.pending[p].size() != 0 && !exclusive[p] && !held_busy[p]) begin
        lhs_session s = env.sb.pending[p][0];
        live[p] = s.started && !s.ended && !s.abort_ok && !s.reset_ok;
      end
    end
    return live;
  endfunction

  // ===========================================================================
  // Aborts and partition resets
  // ===========================================================================

  // One disturbance at a time on a partition with exactly one session
  task disturber();
    bit go;
    forever begin
      int unsigned cand[$];
      int unsigned p;
      int unsigned pick;
      lhs_session  s;
      cand.delete();
      pace(1500, 7000, go);
      if (!go) begin
        break;
      end
      pick = tb_range(0, 99);

      // SES-22: an engine reset with the row IDLE changes nothing
      if (pick < 6) begin
        foreach (play_parts[i]) begin
          if (free_part(play_parts[i])) begin
            cand.push_back(play_parts[i]);
          end
        end
        if (cand.size() != 0) begin
          idle_reset(cand[tb_range(0, cand.size() - 1)]);
        end
        continue;
      end

      foreach (play_parts[i]) begin
        int unsigned q = play_parts[i];
        if (env.sb.pending[q].size() == 1 && !exclusive[q] && !held_busy[q] && int'(q) != periodic_part
            && !env.sb.pending[q][0].abort_ok && !env.sb.pending[q][0].reset_ok) begin
          cand.push_back(q);
        end
      end
      if (cand.size() == 0) begin
        continue;
      end
      p = cand[tb_range(0, cand.size() - 1)];
      s = env.sb.pending[p][0];
      exclusive[p] = 1'b1;
      tb_info($sformatf("soak: disturbance %0d on partition %0d, session %0d started %0d ended %0d", pick, p, s.id,
                        s.started, s.ended));
      if (pick < 50) begin
        s.abort_ok = 1'b1;
        bus.get(1);
        env.sw_abort(p);
        bus.put(1);
        n_aborts++;
      end else if (pick < 80) begin
        s.reset_ok = 1'b1;
        engine_reset(s, 1'b0);
        n_eng_resets++;
      end else if (pick < 90) begin
        s.reset_ok = 1'b1;
        engine_reset(s, 1'b1);
        n_por_resets++;
      end else if (env.parts[p].cur_sess == s && s.started && !s.ended && env.parts[p].shifting_run) begin
        por_alone(s);
        n_por_alone++;
      end else begin
        s.abort_ok = 1'b1;
        bus.get(1);
        env.sw_abort(p);
        bus.put(1);
        n_aborts++;
      end
    end
  endtask

  // RST-3, RST-4: the engine reset alone keeps the sequencer, so a session
  // live in it leaves the partition held. With the power-on reset as well,
  // the sequencer returns to idle at once.
  task engine_reset(lhs_session s, bit por);
    int unsigned p = s.part;
    int unsigned cycles = tb_range(2, 30);
    @(posedge env.sys.part_clk_i[p]);
    #(50);
    env.sys.part_rst_n[p] = 1'b0;
    if (por) begin
      env.sys.part_por_n[p] = 1'b0;
      hold_want[s.id] = HOLD_NO;
    end else if (!s.started) begin
      hold_want[s.id] = HOLD_NO;
    end else if (!s.ended) begin
      hold_want[s.id] = HOLD_YES;
    end else begin
      hold_want[s.id] = HOLD_EITHER;
    end
    ep_link_down = 1'b1;
    repeat (cycles) @(posedge env.sys.part_clk_i[p]);
    if (por) begin
      tb_check(env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0
               && env.parts[p].vif.part_reset === 1'b0,
               $sformatf("RST-4: partition %0d outputs not idle in its power-on reset", p));
    end
    env.sys.part_por_n[p] <= 1'b1;
    env.sys.part_rst_n[p] <= 1'b1;
  endtask

  // PAR-9: the power-on reset alone in mid-shift ends the session with
  // INVALID_STATE and leaves the partition held
  task por_alone(lhs_session s);
    int unsigned p = s.part;
    s.exp_status = STATUS_INVALID_STATE;
    @(posedge env.sys.part_clk_i[p]);
    #(50);
    env.sys.part_por_n[p] = 1'b0;
    repeat (tb_range(2, 30)) @(posedge env.sys.part_clk_i[p]);
    tb_check(env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0
             && env.parts[p].vif.part_reset === 1'b0,
             $sformatf("PAR-9: partition %0d outputs not idle in the power-on reset", p));
    env.sys.part_por_n[p] <= 1'b1;
  endtask

  task idle_reset(int unsigned p);
    logic [31:0] v;
    exclusive[p] = 1'b1;
    @(posedge env.sys.part_clk_i[p]);
    #(50);
    env.sys.part_rst_n[p] = 1'b0;
    ep_link_down = 1'b1;
    repeat (tb_range(2, 30)) @(posedge env.sys.part_clk_i[p]);
    env.sys.part_rst_n[p] <= 1'b1;
    repeat (500) @(posedge env.sys.clk_i);
    bus.get(1);
    env.apb.rd(lhs_env::R_HELD, v);
    bus.put(1);
    tb_check(!v[p] && env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0,
             $sformatf("SES-22: engine reset of idle partition %0d left it held (HELD %06h)", p, v[NUM_PART-1:0]));
    n_idle_resets++;
    exclusive[p] = 1'b0;
  endtask

  // ===========================================================================
  // Commits
  // ===========================================================================

  // TOK-28 to TOK-30: new cost, factor and budget tables in mid-traffic.
  // While the commit is pending the port check prices every session with
  // the lower of the old and new entries (as top_commit does).
  task committer();
    bit go;
    forever begin
      int unsigned new_base[NUM_PART];
      int unsigned new_mbase[NUM_PART];
      int unsigned new_factor[NUM_MODES];
      int unsigned new_los[NUM_MODES];
      int unsigned new_level[NUM_LEVELS];
      int unsigned new_cap;
      int unsigned new_ramp;
      int unsigned top_base;
      pace(5000, 20000, go);
      if (!go) begin
        break;
      end
      new_factor[TOGGLE_PLAIN] = 8;
      for (int m = 1; m < NUM_MODES; m++) begin
        new_factor[m] = tb_chance(30) ? tb_range(1, 8) : env.factor[m];
      end
      for (int m = 0; m < NUM_MODES; m++) begin
        new_los[m] = tb_chance(30) ? new_factor[m] + tb_range(0, 4) : env.los_factor[m];
      end
      top_base = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        new_base[p]  = (play[p] && tb_chance(60)) ? tb_range(10, 90) : env.base[p];
        new_mbase[p] = (play[p] && tb_chance(60)) ? tb_range(10, 90) : env.mbase[p];
        if (play[p] && start_price(new_base[p], new_factor, new_los) > top_base) begin
          top_base = start_price(new_base[p], new_factor, new_los);
        end
        if (play[p] && new_mbase[p] > top_base) begin
          top_base = new_mbase[p];
        end
      end
      for (int l = 0; l < NUM_LEVELS; l++) begin
        new_level[l] = tb_chance(40) ? ((l == 0) ? tb_range(0, 60) : (l == NUM_LEVELS - 1) ? tb_range(700, 1023)
                                                : tb_range(100, 900)) : env.level_budget[l];
      end
      new_cap  = tb_chance(70) ? 1023 : tb_range(500, 1023);
      new_ramp = tb_chance(50) ? 1023 : tb_range(top_base, 400);
      if (new_cap < top_base || new_level[env.pwr.level_acked] < top_base) begin
        ep_unfundable_possible = 1'b1;
      end

      bus.get(1);
      for (int p = 0; p < NUM_PART; p++) begin
        env.apb.wr(lhs_env::R_BASE_COST + 12'(p * 4), 32'(new_base[p]));
        env.apb.wr(lhs_env::R_MEM_BASE_COST + 12'(p * 4), 32'(new_mbase[p]));
      end
      for (int m = 0; m < NUM_MODES; m++) begin
        env.apb.wr(lhs_env::R_MODE_FACTOR + 12'(m * 4), 32'(new_factor[m]));
        env.apb.wr(lhs_env::R_MODE_FACTOR + 12'((NUM_MODES + m) * 4), 32'(new_los[m]));
      end
      for (int l = 0; l < NUM_LEVELS; l++) begin
        env.apb.wr(lhs_env::R_LEVEL_BUDGET + 12'(l * 4), 32'(new_level[l]));
      end
      env.apb.wr(lhs_env::R_BUDGET_CAP, 32'(new_cap));
      env.apb.wr(lhs_env::R_RAMP_STEP, 32'(new_ramp));
      env.tables_changing = 1'b1;
      for (int p = 0; p < NUM_PART; p++) begin
        if (new_base[p] < env.base[p]) begin
          env.base[p] = new_base[p];
        end
        if (new_mbase[p] < env.mbase[p]) begin
          env.mbase[p] = new_mbase[p];
        end
      end
      for (int m = 0; m < NUM_MODES; m++) begin
        if (new_factor[m] < env.factor[m]) begin
          env.factor[m] = new_factor[m];
        end
        if (new_los[m] < env.los_factor[m]) begin
          env.los_factor[m] = new_los[m];
        end
      end
      env.commit();
      env.base         = new_base;
      env.mbase        = new_mbase;
      env.factor       = new_factor;
      env.los_factor   = new_los;
      env.level_budget = new_level;
      env.cap          = new_cap;
      env.ramp_step    = new_ramp;
      env.tables_changing = 1'b0;
      check_in_force();
      bus.put(1);
      n_commits++;
    end
  endtask

  // REG-18: every table in force equals its committed shadow value
  task check_in_force();
    logic [31:0] v;
    int unsigned bad = 0;
    for (int p = 0; p < NUM_PART; p++) begin
      env.apb.rd(lhs_env::R_BASE_COST + lhs_env::R_IN_FORCE + 12'(p * 4), v);
      bad += (v != 32'(env.base[p]));
      env.apb.rd(lhs_env::R_MEM_BASE_COST + lhs_env::R_IN_FORCE + 12'(p * 4), v);
      bad += (v != 32'(env.mbase[p]));
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      env.apb.rd(lhs_env::R_LEVEL_BUDGET + lhs_env::R_IN_FORCE + 12'(l * 4), v);
      bad += (v != 32'(env.level_budget[l]));
    end
    for (int m = 0; m < NUM_MODES; m++) begin
      env.apb.rd(lhs_env::R_MODE_FACTOR + lhs_env::R_IN_FORCE + 12'(m * 4), v);
      bad += (v != 32'(env.factor[m]));
      env.apb.rd(lhs_env::R_MODE_FACTOR + lhs_env::R_IN_FORCE + 12'((NUM_MODES + m) * 4), v);
      bad += (v != 32'(env.los_factor[m]));
    end
    env.apb.rd(lhs_env::R_RAMP_STEP + lhs_env::R_IN_FORCE, v);
    bad += (v != 32'(env.ramp_step));
    env.apb.rd(lhs_env::R_BUDGET_CAP + lhs_env::R_IN_FORCE, v);
    bad += (v != 32'(env.cap));
    tb_check(bad == 0, $sformatf("REG-18: %0d tables in force differ from the committed values", bad));
  endtask

  // ===========================================================================
  // TAP
  // ===========================================================================

  task tap_access(bit write, logic [11:0] addr, logic [31:0] data, output logic [44:0] captured);
    logic [255:0] dout;
    bit           en_ok;
    env.tap.shift(1'b0, lhs_env::TAP_REG_DR_W, 256'({write, addr, data}), dout, en_ok);
    captured = dout[44:0];
    repeat (12) env.tap.tms_step(1'b0);
  endtask

  // Register traffic through REG_ACCESS while the lock keeps APB out, and
  // TAP resets with an access in flight
  task debugger();
    bit go;
    forever begin
      pace(3000, 12000, go);
      if (!go) begin
        break;
      end
      bus.get(1);
      if (tb_chance(75)) begin
        tap_registers();
      end else begin
        tap_reset_in_flight();
      end
      bus.put(1);
    end
  endtask

  // TAP-6 to TAP-10, REG-20: each capture returns the previous access
  task tap_registers();
    logic [255:0] dout;
    logic [44:0]  c;
    logic [31:0]  v;
    bit           en_ok;
    bit           err;
    int unsigned  bounds[4] = '{3000, 8000, 30000, 200000};
    int unsigned  bound = bounds[tb_range(0, 3)];

    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_REG), dout, en_ok);
    repeat (4) env.tap.tms_step(1'b0);
    env.apb.read(lhs_env::R_ID, v, err);
    tb_check(err === 1'b1 && v === 32'h0, "TAP-6: APB read not refused while REG_ACCESS holds the lock");

    tap_access(1'b0, lhs_env::R_STATUS, 32'h0, c);
    tap_access(1'b1, lhs_env::R_WAIT_BOUND, 32'(bound), c);
    tb_check(c[32] === 1'b1 && c[33] === 1'b0 && c[34] === 1'b0 && c[4] === 1'b1,
             $sformatf("TAP-7, TAP-8: STATUS through the TAP %09h, expected VALID and TAP_LOCK", c));
    tap_access(1'b0, lhs_env::R_WAIT_BOUND, 32'h0, c);
    tb_check(c[32] === 1'b1 && c[34] === 1'b0, $sformatf("TAP-8: write of WAIT_BOUND captured %09h", c));
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    tb_check(c[32] === 1'b1 && c[31:0] === 32'(bound),
             $sformatf("TAP-7: WAIT_BOUND read through the TAP %09h, written %0d", c, bound));
    tap_access(1'b0, lhs_env::R_VERSION, 32'h0, c);
    tb_check(c[32] === 1'b1 && c[31:0] === lhs_env::ID_VALUE, $sformatf("TAP-7: ID read through the TAP %09h", c));
    tap_access(1'b0, lhs_env::R_ID, 32'h0, c);
    tb_check(c[32] === 1'b1 && c[31:0] === lhs_env::VERSION_VALUE,
             $sformatf("TAP-7: VERSION read through the TAP %09h", c));
    env.wait_bound = bound;

    // TAP-10: Test-Logic-Reset releases the lock
    env.tap.tlr();
    env.tap.to_idle();
    repeat (2) env.tap.tms_step(1'b0);
    env.apb.rd(lhs_env::R_WAIT_BOUND, v);
    tb_check(v == 32'(bound), $sformatf("TAP-7: WAIT_BOUND reads %0d over APB, %0d written through the TAP", v,
                                        bound));
    n_tap_access += 6;
  endtask

  // RST-5, TAP-10: trst_ni right after a write is shifted in. The write
  // completes in the central domain, the TAP shows IDCODE, and APB is free.
  task tap_reset_in_flight();
    logic [255:0] dout;
    logic [31:0]  v;
    bit           en_ok;
    bit           err;
    int unsigned  old_bound = env.wait_bound;
    int unsigned  bound = (old_bound == 30000) ? 8000 : 30000;

    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_REG), dout, en_ok);
    env.tap.shift(1'b0, lhs_env::TAP_REG_DR_W, 256'({1'b1, lhs_env::R_WAIT_BOUND, 32'(bound)}), dout, en_ok);
    repeat (tb_range(0, 3)) env.tap.tms_step(1'b0);
    env.tap.trst_pulse();

    // The TAP reset is released two TCK edges after trst_ni rises, so the
    // controller is walked to Run-Test/Idle from Test-Logic-Reset
    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b0, 32, '0, dout, en_ok);
    tb_check(en_ok && dout[31:0] === lhs_env::TAP_IDCODE,
             $sformatf("RST-5, TAP-1: IDCODE %08h after trst_ni", dout[31:0]));
    repeat (40) @(posedge env.sys.clk_i);
    env.apb.read(lhs_env::R_WAIT_BOUND, v, err);
    tb_check(!err && v == 32'(bound),
             $sformatf("TAP-10: WAIT_BOUND reads %0d with error %0d after a TAP reset, the write in flight gave %0d",
                       v, err, bound));
    env.wait_bound = v;
    n_tap_resets++;
  endtask

  // ===========================================================================
  // Periodic sessions
  // ===========================================================================

  // REG-13 to REG-16: one partition runs a template from its timer for a
  // few periods. The timer is stopped in mid-period, so records, merged and
  // dropped triggers together equal the expiries.
  task periodic_timer(longint unsigned length);
    lhs_session      s;
    int unsigned     p;
    int unsigned     period;
    int unsigned     expiries;
    int unsigned     cand[$];
    longint unsigned start_exec;
    longint unsigned stop_exec;
    logic [31:0]     merged;
    logic [31:0]     dropped;
    bit              go;

    pace(0, 2000, go);
    if (!go) begin
      return;
    end
    bus.get(1);
    foreach (play_parts[i]) begin
      if (free_part(play_parts[i])) begin
        cand.push_back(play_parts[i]);
      end
    end
    if (cand.size() == 0) begin
      bus.put(1);
      return;
    end
    p        = cand[tb_range(0, cand.size() - 1)];
    period   = tb_range(2500, 7000);
    expiries = tb_range(2, 4);
    if (longint'(expiries + 1) * period + 4000 > length) begin
      expiries = 1;
    end
    periodic_part = p;
    s = new_session(p);
    s.corrupt_window = -1;
    s.broken_chain   = -1;
    s.target_div     = 5'(tb_range(DIV_MIN, DIV_MAX));
    env.prepare(s);
    s.reused = 1'b1;
    env.parts[p].template = s;
    periodic_runs_base    = env.sb.records_of[p];
    env.apb.rd(lhs_env::R_TRIG_MERGED, merged);
    env.apb.rd(lhs_env::R_TRIG_DROPPED, dropped);
    ep_merged  = merged[15:0];
    ep_dropped = dropped[15:0];
    env.apb.wr(lhs_env::R_TEMPLATE_CMD + 12'(p * 4),
               {11'h0, s.target_div, 2'h0, s.stored_launch(), s.kind, 2'h0, s.mode, 8'h0});
    env.apb.wr(lhs_env::R_TEMPLATE_ADDR + 12'(p * 4), s.desc_addr);
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period));
    start_exec = env.cycle;
    bus.put(1);
    tb_info($sformatf("soak: periodic partition %0d, period %0d, %0d expiries: %s", p, period, expiries,
                      s.describe()));

    // Stop between two expiries, with the bus held from well before
    while (env.cycle < start_exec + longint'(expiries) * period + period / 2 - 1000) begin
      @(posedge env.sys.clk_i);
    end
    bus.get(1);
    while (env.cycle < start_exec + longint'(expiries) * period + period / 2) begin
      @(posedge env.sys.clk_i);
    end
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'h0);
    stop_exec = env.cycle;
    bus.put(1);

    // Expiries fall N + 1 cycles after the start's execution edge and every
    // N after (REG-13). Both writes return one edge after their execution
    // edges, so the difference is exact. An expiry within two cycles of the
    // stop is counted either way, which only happens when the bus came late.
    periodic_expiries = 0;
    periodic_loose    = 1'b0;
    for (longint unsigned t = period + 1; t < stop_exec - start_exec + 3; t += period) begin
      if (t + 2 >= stop_exec - start_exec) begin
        periodic_loose = 1'b1;
      end else begin
        periodic_expiries++;
      end
    end
    n_periodic++;
  endtask

  // ===========================================================================
  // Epoch ends
  // ===========================================================================

  // Every record drained, the top budget back, then exact sticky causes
  task end_quiet();
    longint unsigned start = env.cycle;
    logic [31:0]     irq;
    logic [31:0]     fault;
    logic [31:0]     v;

    bus.get(1);
    if (env.level_budget[NUM_LEVELS - 1] < 1023 || env.cap < 1023) begin
      env.apb.wr(lhs_env::R_LEVEL_BUDGET + 12'((NUM_LEVELS - 1) * 4), 32'd1023);
      env.apb.wr(lhs_env::R_BUDGET_CAP, 32'd1023);
      env.tables_changing = 1'b1;
      env.commit();
      env.level_budget[NUM_LEVELS - 1] = 1023;
      env.cap                          = 1023;
      env.tables_changing              = 1'b0;
      n_commits++;
    end
    bus.put(1);
    if (env.pwr.level_acked != NUM_LEVELS - 1) begin
      env.pwr.request(NUM_LEVELS - 1);
      n_raises++;
    end

    forever begin
      logic [31:0] queued;
      logic [31:0] active;
      repeat (500) @(posedge env.sys.clk_i);
      bus.get(1);
      drain();
      env.apb.rd(lhs_env::R_QUEUE_STATUS, queued);
      env.apb.rd(lhs_env::R_ACTIVE, active);
      bus.put(1);
      if (env.sb.outstanding() == 0 && held_tasks == 0 && queued[9] && active[NUM_PART-1:0] == '0
          && (periodic_part < 0 || (env.parts[periodic_part].template_runs.size() == 0
                                    && !env.parts[periodic_part].running))) begin
        break;
      end
      if (env.cycle - start > 800000) begin
        tb_error($sformatf("soak: epoch %0d still has %0d records, %0d held partitions and %0d commands outstanding",
                           epoch, env.sb.outstanding(), held_tasks, queued[4:0]));
        break;
      end
    end
    repeat (1000) @(posedge env.sys.clk_i);

    bus.get(1);
    drain();
    if (periodic_part >= 0) begin
      check_periodic();
    end
    env.read_ring_head(v);
    tb_check(int'(v) == env.ring_tail, $sformatf("MEM-10: RING_HEAD %0d with every record read, tail %0d", v,
                                                 env.ring_tail));
    env.apb.rd(lhs_env::R_ACTIVE, v);
    tb_check(v[NUM_PART-1:0] == '0, $sformatf("SES-20: ACTIVE %06h with every session over", v[NUM_PART-1:0]));
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[NUM_PART-1:0] == '0, $sformatf("SES-17: HELD %06h with every partition released", v[NUM_PART-1:0]));

    // REG-7, REG-8: the causes of this epoch, exactly
    env.apb.rd(lhs_env::R_IRQ_STATUS, irq);
    env.apb.rd(lhs_env::R_FAULT_STATUS, fault);
    check_cause(irq[lhs_env::IRQ_SESSION_DONE], ep_done, "IRQ_STATUS.SESSION_DONE", ep_lost);
    check_cause(irq[lhs_env::IRQ_SESSION_FAIL], ep_fail, "IRQ_STATUS.SESSION_FAIL", ep_lost);
    check_cause(irq[lhs_env::IRQ_BAD_DESCRIPTOR], ep_bad_desc, "IRQ_STATUS.BAD_DESCRIPTOR");
    check_cause(irq[lhs_env::IRQ_QUIESCE_TIMEOUT], ep_timeout, "IRQ_STATUS.QUIESCE_TIMEOUT");
    check_cause(irq[lhs_env::IRQ_RECORD_LOST], ep_lost, "IRQ_STATUS.RECORD_LOST");
    check_cause(irq[lhs_env::IRQ_PUSH_REFUSED], ep_refused, "IRQ_STATUS.PUSH_REFUSED");
    check_cause(irq[IRQ_TRIGGER_DROPPED], ep_trigger_dropped, "IRQ_STATUS.TRIGGER_DROPPED");
    tb_check(!irq[lhs_env::IRQ_UNFUNDABLE] || ep_unfundable_possible,
             "TOK-14: UNFUNDABLE set although no budget, cap or ramp step lay below a start cost");
    check_cause(fault[0], env.axi.reads_err != ep_read_errors, "FAULT_STATUS.AXI_ERROR");
    check_cause(fault[1], ep_engine_reset, "FAULT_STATUS.ENGINE_RESET");
    check_cause(fault[2], ep_link_down, "FAULT_STATUS.LINK_DOWN");
    check_cause(fault[3], ep_invalid, "FAULT_STATUS.INVALID_STATE");
    repeat (2) @(posedge env.sys.clk_i);
    tb_check(env.ras.vif.irq === |irq[7:0], $sformatf("REG-8: irq_o %b with IRQ_STATUS %02h", env.ras.vif.irq,
                                                       irq[7:0]));
    tb_check(env.ras.vif.fault === |fault[3:0], $sformatf("REG-8: fault_o %b with FAULT_STATUS %01h",
                                                          env.ras.vif.fault, fault[3:0]));
    periodic_part = -1;

    // Section 6.6, MEM-22: RAS reports of this epoch
    env.sb.check_ras(env.ras);
    clear_causes();
    bus.put(1);
  endtask

  // A loose cause is left unchecked, for SESSION_DONE and SESSION_FAIL in an
  // epoch with a lost record
  function void check_cause(bit seen, bit want, string what, bit loose = 1'b0);
    if (loose && seen && !want) begin
      return;
    end
    if (loose && !seen && want) begin
      return;
    end
    tb_check(seen == want, $sformatf("REG-7: %s is %0d at the end of epoch %0d, expected %0d", what, seen, epoch,
                                     want));
  endfunction

  task check_periodic();
    logic [31:0] merged;
    logic [31:0] dropped;
    int unsigned p = periodic_part;
    int unsigned runs;
    int unsigned total;
    env.apb.rd(lhs_env::R_TRIG_MERGED, merged);
    env.apb.rd(lhs_env::R_TRIG_DROPPED, dropped);
    runs = n_periodic_epoch_runs();
    tb_info($sformatf("soak: periodic partition %0d, %0d expiries, %0d records, %0d merged, %0d dropped", p,
                      periodic_expiries, runs, merged[15:0] - ep_merged, dropped[15:0] - ep_dropped));
    total = runs + (merged[15:0] - ep_merged) + (dropped[15:0] - ep_dropped);
    tb_check(total == periodic_expiries || (periodic_loose && total == periodic_expiries + 1),
             $sformatf("REG-13 to REG-16: %0d records, %0d merged and %0d dropped triggers for %0d expiries%s", runs,
                       merged[15:0] - ep_merged, dropped[15:0] - ep_dropped, periodic_expiries,
                       periodic_loose ? " and one at the stop" : ""));
    ep_trigger_dropped = dropped[15:0] != ep_dropped;
    env.parts[p].template = null;
  endtask

  function int unsigned n_periodic_epoch_runs();
    return env.sb.records_of[periodic_part] - periodic_runs_base;
  endfunction

  // Clears every sticky cause once nothing is in flight, and starts the
  // epoch's expectations afresh
  task clear_causes();
    logic [31:0] v;
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'hff);
    env.apb.wr(lhs_env::R_FAULT_STATUS, 32'hf);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[7:0] == 8'h0, $sformatf("REG-7: IRQ_STATUS %02h after clearing every cause", v[7:0]));
    repeat (2) @(posedge env.sys.clk_i);
    tb_check(env.ras.vif.irq === 1'b0, "REG-8: irq_o high with every cause cleared");
    env.sb.failed.delete();
    env.sb.failed_slot.delete();
    env.sb.lost.delete();
    env.sb.lost_slot.delete();
    env.sb.lost_mem.delete();
    lost_seen = 0;
    env.ras.reports.delete();
    ep_done                = 1'b0;
    ep_fail                = 1'b0;
    ep_bad_desc            = 1'b0;
    ep_timeout             = 1'b0;
    ep_lost                = 1'b0;
    ep_refused             = 1'b0;
    ep_unfundable_possible = 1'b0;
    ep_engine_reset        = 1'b0;
    ep_link_down           = 1'b0;
    ep_invalid             = 1'b0;
    ep_trigger_dropped     = 1'b0;
    ep_read_errors         = env.axi.reads_err;
  endtask

  // RST-2, SES-21: a central reset in mid-traffic. Sessions live in their
  // sequencer leave their partitions held, idle partitions are untouched,
  // and no record of a session outstanding at the reset is written.
  task end_central();
    logic [NUM_PART-1:0] must;
    logic [NUM_PART-1:0] may;
    logic [NUM_PART-1:0] held;
    logic [31:0]         v;
    bit                  err;
    int unsigned         n;

    bus.get(1);
    drain();
    env.reg_poll_enable = 1'b0;
    env.tables_changing = 1'b1;
    // Section 6.6: a failed record read before the reset has at most one
    // report, because its report may still be queued
    foreach (env.sb.failed[i]) begin
      int cnt = 0;
      foreach (env.ras.reports[k]) begin
        if (env.ras.reports[k].data.event_code == RAS_SESSION && env.ras.reports[k].data.part == env.sb.failed[i].part
            && env.ras.reports[k].data.tag == env.sb.failed[i].tag) begin
          cnt++;
        end
      end
      tb_check(cnt <= 1, $sformatf("RAS: %0d reports for one record of partition %0d", cnt, env.sb.failed[i].part));
    end

    // RST-2: the partitions are classified at the edge the reset falls. A
    // session in its quiesce wait or between clamp and reset pulse is live
    // in its engine for at least 20 more partition cycles, far longer than
    // the link takes to go down, so it must end held. Near the end of a
    // session, or with a release under way, either outcome is allowed.
    reset_gen++;
    @(posedge env.sys.clk_i);
    #(100);
    env.sys.rst_n = 1'b0;
    must = '0;
    may  = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      bit req   = env.parts[p].vif.quiesce_req === 1'b1;
      bit ack   = env.parts[p].vif.quiesce_ack === 1'b1;
      bit clamp = env.parts[p].vif.clamp === 1'b1;
      bit rst   = env.parts[p].vif.part_reset === 1'b1;
      if (env.sb.pending[p].size() != 0 || held_busy[p] || req) begin
        may[p] = 1'b1;
      end
      if (req && !held_busy[p] && ((clamp && !rst) || (!clamp && !ack))) begin
        must[p] = 1'b1;
      end
    end
    repeat (tb_range(2, 20)) @(posedge env.sys.clk_i);
    env.sys.rst_n <= 1'b1;
    env.apb.read(lhs_env::R_ID, v, err);
    tb_check(!err && v === lhs_env::ID_VALUE,
             $sformatf("REG-2: first access after the central reset read ID %08h with error %0d", v, err));
    env.check_reset_values("after a central reset in mid-traffic", env.repair_pushed);
    n_central++;
    tb_info($sformatf("soak: central reset, sessions live in the sequencer on %06h, outstanding on %06h", must,
                      may));

    // Model state after the reset
    for (int p = 0; p < NUM_PART; p++) begin
      env.sb.pending[p].delete();
      env.sb.last_tag[p]     = '0;
      env.parts[p].sess_q.delete();
      env.parts[p].cur_sess  = null;
      env.parts[p].template  = null;
      env.parts[p].template_runs.delete();
      env.parts[p].qack_mode = QACK_NORMAL;
      held_busy[p]           = 1'b0;
      exclusive[p]           = 1'b0;
    end
    hold_want.delete();
    quiesce_special.delete();
    bad_desc.delete();
    for (int i = env.axi.errs.size() - 1; i >= 0; i--) begin
      if (env.axi.errs[i].on_write) begin
        env.axi.errs.delete(i);
      end
    end
    env.ring_tail = 0;
    env.ring_size = ring_size_pick();
    periodic_part = -1;
    soak_setup_after_reset();
    env.tables_changing = 1'b0;

    // Every engine aborts at once when its link goes down, so the ports show
    // the held partitions well within 2,000 cycles. HELD must follow them
    // once every engine has reported (SES-1, SES-21).
    repeat (2000) @(posedge env.sys.clk_i);
    held = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      held[p] = env.parts[p].vif.quiesce_req === 1'b1 && env.parts[p].vif.clamp === 1'b1
                && env.parts[p].vif.part_reset === 1'b1;
    end
    n_held_checks++;
    tb_check((held & must) == must && (held & ~may) == '0,
             $sformatf("RST-2: partitions %06h held after a central reset, live sessions on %06h, outstanding on %06h",
                       held, must, may));
    for (int p = 0; p < NUM_PART; p++) begin
      if (!may[p]) begin
        tb_check(env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0,
                 $sformatf("RST-2: idle partition %0d touched by the central reset", p));
      end
    end
    v = '0;
    for (n = 0; n < 100 && (v[NUM_PART-1:0] & play) != (held & play); n++) begin
      env.apb.rd(lhs_env::R_HELD, v);
      if ((v[NUM_PART-1:0] & play) != (held & play)) begin
        repeat (200) @(posedge env.sys.clk_i);
      end
    end
    tb_check((v[NUM_PART-1:0] & play) == (held & play),
             $sformatf("SES-11, SES-21: HELD %06h after a central reset, partitions %06h held at the ports",
                       v[NUM_PART-1:0], held));

    // Release every held partition
    for (int p = 0; p < NUM_PART; p++) begin
      if (held[p]) begin
        env.sw_release(p);
        n_releases++;
      end
    end
    for (n = 0; n < 100 && v[NUM_PART-1:0] != '0; n++) begin
      repeat (200) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
    end
    tb_check(v[NUM_PART-1:0] == '0, $sformatf("SES-17: HELD %06h after releasing every partition", v[NUM_PART-1:0]));
    repeat (500) @(posedge env.sys.clk_i);
    for (int p = 0; p < NUM_PART; p++) begin
      tb_check(env.parts[p].vif.clamp === 1'b0 && env.parts[p].vif.quiesce_req === 1'b0
               && env.parts[p].vif.part_reset === 1'b0,
               $sformatf("PAR-6: partition %0d outputs not deasserted after the releases", p));
    end
    clear_causes();
    bus.put(1);
  endtask

  // The registers are back at their reset values, so everything is
  // programmed again. The acknowledged budget is 0 end_at the power
  // controller's next request.
  task soak_setup_after_reset();
    env.program_all();
    env.pwr.request(NUM_LEVELS - 1);
    env.reg_poll_enable = 1'b1;
  endtask

  // ===========================================================================
  // Report
  // ===========================================================================

  task report();
    tb_info($sformatf({"soak: %0d sessions: plain %0d, weight 1/2 %0d, 1/4 %0d, 1/8 %0d; masks none %0d, memory %0d, ",
                       "PRPG %0d; reseed %0d, flush %0d (broken chain %0d), X sources %0d, corrupted window %0d, ",
                       "chains over 64 cells %0d, second session queued %0d"},
                      n_sessions, n_mode[0], n_mode[1], n_mode[2], n_mode[3], n_mask[0], n_mask[1], n_mask[2],
                      n_reseed, n_flush, n_broken, n_x, n_corrupt, n_long, n_double));
    tb_info($sformatf({"soak: records PASS %0d, FAIL %0d, BAD_DESCRIPTOR %0d, AXI_ERROR %0d, QUIESCE_TIMEOUT %0d, ",
                       "SOFTWARE_ABORT %0d, ENGINE_RESET %0d, INVALID_STATE %0d; periodic timers %0d with %0d runs"},
                      n_status[0], n_status[1], n_status[2], n_status[3], n_status[4], n_status[5], n_status[6],
                      n_status[8], n_periodic, n_periodic_runs));
    tb_info($sformatf({"soak: %0d epochs, cuts %0d (%0d below the oldest session's divider-16 price), raises %0d, ",
                       "commits %0d, aborts %0d, engine resets %0d (%0d idle), power-on resets %0d (%0d alone), ",
                       "central resets %0d, TAP accesses %0d, TAP resets %0d"},
                      epoch, n_cuts, n_cuts_oldest, n_raises, n_commits, n_aborts, n_eng_resets, n_idle_resets,
                      n_por_resets, n_por_alone, n_central, n_tap_access, n_tap_resets));
    tb_info($sformatf({"soak: bad descriptors %0d, read errors %0d, record write errors %0d, quiesce faults %0d, ",
                       "refused pushes %0d, ring full seen %0d, ring holds %0d, releases %0d, held checks %0d, ",
                       "register checks %0d"},
                      n_bad_desc, n_read_err, n_write_err, n_timeout, n_refused, n_ring_full, n_ring_holds,
                      n_releases, n_held_checks, n_irq_checks));
    tb_info($sformatf("soak: %0d memory sessions of %0d memories, %0d memory records and %0d memory session records checked",
                      n_mem_sessions, n_memories, env.sb.mem_records_checked, env.sb.mem_sessions_checked));
    tb_info($sformatf("soak: %0d LOS sessions, %0d of them refused for ORDER HALF_FULL", n_los, n_los_refused));
    tb_check(n_sessions > 0 && env.sb.records_checked > 0, "soak: no session ran");
    tb_check(n_mem_sessions > 0 && env.sb.mem_sessions_checked > 0, "soak: no memory session ran");
    tb_check(n_los > n_los_refused, "soak: no LOS session ran");
  endtask

endclass

// ===========================================================================
// Aborts in the flush
// ===========================================================================

// PAR-11, PAR-28: a software abort taken while the chain-integrity flush
// shifts. Every enable stops at the next edge, and until then the chain
// inputs keep the value of the period, which the partition model checks.
// The soak found this case, and the test repeats it at chosen points.
class lhs_test_flush_abort extends lhs_test_base;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    setup();
    env.sb.strict_timing = 1'b0;
    for (int i = 0; i < 6; i++) begin
      lhs_session  s = plain_session(16, 100, 2, tb_range(DIV_MIN, DIV_MAX), capture_order_e'(tb_range(0, 3)));
      int unsigned depth = tb_range(2, 90);
      logic [31:0] v;
      int unsigned n;
      s.flush    = 1'b1;
      s.abort_ok = 1'b1;
      env.launch(s);
      while (!(s.started && env.parts[16].shifts[0] - s.base_shifts >= depth) && s.t_record == 0) begin
        @(posedge env.parts[16].vif.clk_i);
      end
      repeat (tb_range(0, 15)) @(posedge env.parts[16].vif.clk_i);
      tb_check(env.parts[16].shifts[0] - s.base_shifts < 104, "test: the abort missed the flush");
      tb_info($sformatf("flush_abort: abort of session %0d in flush period %0d of 104 at divider %0d", s.id,
                        env.parts[16].shifts[0] - s.base_shifts, env.parts[16].shift_period));
      env.sw_abort(16);
      env.wait_records(1000000);
      tb_check(s.seen_status == STATUS_SOFTWARE_ABORT,
               $sformatf("SES-13: abort in the flush gave status %0d", s.seen_status));
      v = '0;
      for (n = 0; n < 50 && !v[16]; n++) begin
        repeat (100) @(posedge env.sys.clk_i);
        env.apb.rd(lhs_env::R_HELD, v);
      end
      tb_check(v[16], "SES-11: partition not held after an abort in the flush");
      env.sw_release(16);
      repeat (2000) @(posedge env.sys.clk_i);
    end
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_soak_test(string name, lhs_env env);
  lhs_test_soak        t_soak;
  lhs_test_flush_abort t_flush;
  case (name)
    "soak": begin
      t_soak = new(env, name);
      return t_soak;
    end
    "flush_abort": begin
      t_flush = new(env, name);
      return t_flush;
    end
    default: return null;
  endcase
endfunction

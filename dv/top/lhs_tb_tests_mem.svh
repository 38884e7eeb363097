// =============================================================================
// lhs_tb_tests_mem.svh
// Memory BIST sessions at the top level
// =============================================================================

// =============================================================================
// Events at a memory BIST unit, logged by the cover monitor
// =============================================================================

// One pause or throttle that reached the unit, in the monitor's cycles
class lhs_mem_rate_arrival;
  longint unsigned arrive;
  time             arrive_t;
  bit              pause;
  bit              taken;
  longint unsigned taken_at;
  bit              op_seen;
  longint unsigned last_op;
endclass

// Rate arrivals and the end of testing of one memory session, found by its
// descriptor. Logs are kept only while a test enables them.
class lhs_mem_unit_log;
  static bit              enabled;
  static lhs_mem_unit_log logs[$];

  lhs_mem_desc            desc;
  lhs_mem_rate_arrival    arrivals[$];
  bit                     stopped;
  time                    stop_t;
  time                    last_op_t;

  static function lhs_mem_unit_log find(lhs_mem_desc d, bit create = 1'b0);
    lhs_mem_unit_log l;
    foreach (logs[i]) begin
      if (logs[i].desc == d) begin
        return logs[i];
      end
    end
    if (!create || !enabled || d == null) begin
      return null;
    end
    l      = new();
    l.desc = d;
    logs.push_back(l);
    return l;
  endfunction

  // Arrivals from time t on
  function void arrivals_after(time t, output lhs_mem_rate_arrival found[$]);
    found.delete();
    foreach (arrivals[i]) begin
      if (arrivals[i].arrive_t >= t) begin
        found.push_back(arrivals[i]);
      end
    end
  endfunction
endclass

class lhs_test_mem extends lhs_test_base;

  // Set by the interrupt-driven ring service
  int unsigned irq_services;
  int unsigned irq_records;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  // ===========================================================================
  // Building sessions
  // ===========================================================================

  // March C- over one background on count memories of random small shape
  function lhs_mem_desc small_desc(int unsigned count, int unsigned max_bits = 4, int unsigned min_bits = 1);
    lhs_mem_desc d = new();
    d.min_count     = count;
    d.max_count     = count;
    d.min_addr_bits = min_bits;
    d.max_addr_bits = max_bits;
    d.prior_percent = 0;
    d.use_march_c   = 1'b1;
    if (!d.randomize()) begin
      tb_error("memory descriptor randomization failed");
    end
    d.backgrounds = 4'b0001;
    d.repair      = 1'b1;
    d.order       = 1'b0;
    return d;
  endfunction

  // One memory with the shape given, March C-, one background
  function lhs_mem_desc one_memory(int unsigned id, int unsigned addr_bits, int unsigned width,
                                   int unsigned mux_log2 = 0, int unsigned spare_rows = 0,
                                   int unsigned spare_ios = 0, int unsigned latency = 1,
                                   lhs_repair_t prior = '0);
    lhs_mem_desc d = new();
    d.set_count(1);
    d.entry[0].set(id, addr_bits, width, mux_log2, spare_rows, spare_ios, latency, prior);
    return d;
  endfunction

  function lhs_session mem_session(int unsigned part, lhs_mem_desc d, int unsigned div);
    lhs_session s = new();
    s.part          = PART_W'(part);
    s.mode          = TOGGLE_PLAIN;
    s.target_div    = DIV_W'(div);
    s.chain_len     = 1;
    s.pattern_count = 1;
    s.make_memory(d);
    return s;
  endfunction

  // Fault-free memories of the descriptor, to which a case adds faults
  function void build_memories(lhs_session s);
    s.mdesc.models(s.mmodels, tb_rand64());
  endfunction

  // Memory session of random shape for mixed traffic
  function lhs_session random_mem_session(int unsigned part, int unsigned max_count, int unsigned max_bits);
    lhs_mem_desc d = new();
    lhs_session  s;
    d.min_count     = 1;
    d.max_count     = max_count;
    d.max_addr_bits = max_bits;
    d.prior_percent = 30;
    d.use_march_c   = tb_chance(50);
    if (!d.randomize()) begin
      tb_error("memory descriptor randomization failed");
    end
    if (d.background_count() > 2) begin
      d.backgrounds = 4'b0101;
    end
    s = mem_session(part, d, tb_range(DIV_MIN, DIV_MAX));
    build_memories(s);
    foreach (s.mmodels[i]) begin
      if (tb_chance(50)) begin
        s.mmodels[i].random_faults(tb_range(1, 3), tb_chance(30));
      end
    end
    return s;
  endfunction

  // ===========================================================================
  // Software
  // ===========================================================================

  // Memory registers, with the memory base costs in force read back
  task setup_mem();
    logic [31:0] v;
    setup();
    for (int p = 0; p < NUM_PART; p++) begin
      env.apb.rd(lhs_env::R_MEM_BASE_COST + lhs_env::R_IN_FORCE + 12'(p * 4), v);
      tb_check(v == 32'(env.mbase[p]),
               $sformatf("MBS-8: MEM_BASE_COST_IF %0d reads %0d, committed %0d", p, v, env.mbase[p]));
    end
  endtask

  // Drains the ring only from the interrupt handler, with RECORD_WRITTEN the
  // only enabled cause. A record written after the cause was last cleared
  // must have set it again (MBS-24), and a record that raised nothing would
  // leave the ring full and the records missing.
  task irq_service(longint unsigned max_cycles);
    logic [31:0]     head_a;
    logic [31:0]     head_b;
    logic [31:0]     irq;
    longint unsigned start = env.cycle;
    env.apb.wr(lhs_env::R_IRQ_ENABLE, 32'(1 << lhs_env::IRQ_RECORD_WRITTEN));
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'(1 << lhs_env::IRQ_RECORD_WRITTEN));
    env.read_ring_head(head_a);
    env.drain_ring();
    while (env.sb.outstanding() != 0) begin
      while (env.ras.vif.irq !== 1'b1 && env.cycle - start <= max_cycles) begin
        @(posedge env.sys.clk_i);
      end
      if (env.cycle - start > max_cycles) begin
        tb_error($sformatf("%0d records still missing after %0d cycles of interrupt-driven service",
                           env.sb.outstanding(), max_cycles));
        break;
      end
      repeat (tb_range(0, 40)) @(posedge env.sys.clk_i);
      env.read_ring_head(head_b);
      env.apb.rd(lhs_env::R_IRQ_STATUS, irq);
      tb_check(irq[lhs_env::IRQ_RECORD_WRITTEN] === 1'b1 || head_b == head_a,
               $sformatf("MBS-24: head moved from %0d to %0d since RECORD_WRITTEN was cleared, IRQ_STATUS %08h",
                         head_a, head_b, irq));
      env.apb.wr(lhs_env::R_IRQ_STATUS, 32'(1 << lhs_env::IRQ_RECORD_WRITTEN));
      env.read_ring_head(head_a);
      irq_records += (head_a + env.ring_size - env.ring_tail) % env.ring_size;
      env.drain_ring();
      irq_services++;
    end
    env.apb.wr(lhs_env::R_IRQ_ENABLE, 32'h0000_00ff);
  endtask

  // Waits until the partition has issued n memory operations more
  task wait_ops(int unsigned p, longint unsigned n, longint unsigned max_cycles = 300000);
    longint unsigned start = env.parts[p].steps.ops;
    longint unsigned c0    = env.cycle;
    logic [31:0]     st;
    logic [31:0]     q;
    while (env.parts[p].steps.ops < start + n && env.cycle - c0 < max_cycles) begin
      @(posedge env.parts[p].vif.clk_i);
    end
    if (env.parts[p].steps.ops < start + n) begin
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(p * 4), st);
      env.apb.rd(lhs_env::R_QUEUE_STATUS, q);
      tb_error($sformatf("partition %0d issued %0d of %0d memory operations in %0d cycles, PART_STATUS %08h, QUEUE_STATUS %08h",
                         p, env.parts[p].steps.ops - start, n, max_cycles, st, q));
    end
  endtask

  // Outcome that a case sets up, from the model
  function void expect_outcome(lhs_session s, int unsigned i, mem_outcome_e want, string what);
    tb_check(s.mref.result[i].record.outcome == want,
             $sformatf("%s: the model gives %s for memory %0d, the case is built for %s (%s)", what,
                       s.mref.result[i].record.outcome.name(), i, want.name(), s.mref.describe(i)));
  endfunction

  // ===========================================================================
  // Top
  // ===========================================================================

  virtual task run();
    case (name)
      "mem_smoke":    run_smoke();
      "mem_desc":     run_desc();
      "mem_irq_ring": run_irq_ring();
      "mem_ring_full": run_ring_full();
      "mem_spares":   run_spares();
      "mem_faults":   run_faults();
      "mem_repair_off",
      "mem_no_spares",
      "mem_prior":    run_repair_modes();
      "mem_geometry": run_geometry();
      "mem_large":    run_large();
      "mem_repair_abort": run_repair_abort();
      "mem_step_cuts": run_step_cuts();
      "mem_random":   run_random();
      "mem_cut_below": run_cut_below();
      "mem_quiesce_timeout": run_quiesce(QACK_NEVER);
      "mem_quiesce_late": run_quiesce(QACK_LATE);
      "mem_reset_central",
      "mem_reset_engine",
      "mem_reset_por": run_reset();
      "mem_periodic": run_periodic_mem();
      "mem_abort_race": run_abort_race_mem();
      default:        tb_error($sformatf("no memory test %s", name));
    endcase
  endtask

  // ===========================================================================
  // One session end to end
  // ===========================================================================

  // Two memories, one with a stuck-at cell that a spare row repairs. The
  // session's kind shows in PART_STATUS, its price in PART_TOKENS, and its
  // records raise RECORD_WRITTEN and SESSION_DONE.
  task run_smoke();
    lhs_mem_desc d = new();
    lhs_session  s;
    logic [31:0] v;
    bit          kind_seen;
    setup_mem();
    env.apb.rd(lhs_env::R_VERSION, v);
    tb_check(v == lhs_env::VERSION_VALUE, $sformatf("VERSION reads %08h", v));

    // MEM_BASE_COST is a shadow register: in force only after COMMIT
    env.apb.wr(lhs_env::R_MEM_BASE_COST + 12'd8, 32'd99);
    env.apb.rd(lhs_env::R_MEM_BASE_COST + 12'd8, v);
    tb_check(v == 32'd99, $sformatf("MEM_BASE_COST 2 reads %0d after a write of 99", v));
    env.apb.rd(lhs_env::R_MEM_BASE_COST + lhs_env::R_IN_FORCE + 12'd8, v);
    tb_check(v == 32'(env.mbase[2]), $sformatf("MEM_BASE_COST_IF 2 reads %0d before the commit", v));
    env.tables_changing = 1'b1;
    env.commit();
    env.mbase[2] = 99;
    env.tables_changing = 1'b0;
    env.apb.rd(lhs_env::R_MEM_BASE_COST + lhs_env::R_IN_FORCE + 12'd8, v);
    tb_check(v == 32'd99, $sformatf("MEM_BASE_COST_IF 2 reads %0d after the commit", v));
    d.set_count(2);
    d.backgrounds = 4'b0011;
    d.entry[0].set(5, 6, 16, 1, 1, 1, 2);
    d.entry[1].set(9, 5, 64, 0, 2, 2, 1);
    s = mem_session(3, d, 8);
    build_memories(s);
    s.mmodels[1].add_fault(lhs_mem_fault::stuck_at(7, 40, 1'b1));
    env.launch(s);
    expect_outcome(s, 0, MEM_PASS, "smoke");
    expect_outcome(s, 1, MEM_REPAIRED, "smoke");
    fork
      watch_tokens(s);
    join_none
    kind_seen = 1'b0;
    while (s.t_record == 0 && !kind_seen) begin
      repeat (50) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(3 * 4), v);
      if (v[2:0] == ROW_RUNNING) begin
        kind_seen = 1'b1;
        tb_check(v[lhs_env::PART_STATUS_KIND] === 1'b1,
                 $sformatf("PART_STATUS.KIND %b for a running memory session", v[lhs_env::PART_STATUS_KIND]));
      end
    end
    tb_check(kind_seen, "PART_STATUS never showed the memory session running");
    env.wait_records(2000000);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_RECORD_WRITTEN] && v[lhs_env::IRQ_SESSION_DONE] && !v[lhs_env::IRQ_SESSION_FAIL],
             $sformatf("MBS-24: IRQ_STATUS %08h after a passing memory session", v));
    env.apb.rd(lhs_env::R_PART_STATUS + 12'(3 * 4), v);
    tb_check(v[2:0] == ROW_IDLE, $sformatf("PART_STATUS %08h after the session", v));
    check_mem_debug(s);
  endtask

  // Section 11.11: after the session the engine's debug segment shows the
  // phase done and the outcome of the last memory
  task check_mem_debug(lhs_session s);
    logic [255:0] dout;
    int unsigned  p = s.part;
    int unsigned  last = s.mdesc.count - 1;
    read_debug(p, dout);
    tb_check(dout[p + 216 +: 3] === 3'd6 && dout[p + 219 +: 2] === 2'(s.mref.result[last].record.outcome)
             && dout[p + 221 +: 3] === 3'd0,
             $sformatf("section 11.11: debug segment phase %0d, last outcome %0d, expected 6 and %0d",
                       dout[p + 216 +: 3], dout[p + 219 +: 2], s.mref.result[last].record.outcome));
  endtask

  // The engine's debug segment through its SIB. Bit k of the segment lands
  // at dout[p + k].
  task read_debug(int unsigned p, output logic [255:0] dout);
    logic [255:0] din;
    bit           en_ok;
    env.tap.tlr();
    env.tap.to_idle();
    env.tap.shift(1'b1, lhs_env::TAP_IR_W, 256'(lhs_env::TAP_IR_SIB), dout, en_ok);
    din    = '0;
    din[p] = 1'b1;
    env.tap.shift(1'b0, NUM_PART, din, dout, en_ok);
    repeat (8) env.tap.tms_step(1'b0);
    env.tap.shift(1'b0, NUM_PART + 224, din, dout, en_ok);
    tb_check(dout[p + 224] === 1'b1, "TAP-12: open SIB does not capture 1");
    env.tap.tlr();
  endtask

  // Section 11.11 in a pause after ops operations of the session: memory,
  // phase, element and address of the last step, and in the first pass of
  // a memory its fails so far. A model of its own keeps the trace and every
  // fail. The first pass runs from the PRIOR load to the next repair write,
  // and a fail names its read by background, element, address and operation.
  task check_paused_debug(lhs_session s, longint unsigned ops);
    lhs_mbist_ref r = new(s.mdesc);
    logic [255:0] dout;
    lhs_mem_op_t  last;
    int unsigned  p = s.part;
    int unsigned  index = 0;
    int           fails = -1;
    longint       n = 0;
    bit           found = 1'b0;

    r.keep_trace = 1'b1;
    r.keep_fails = '1;
    foreach (s.mmodels[i]) begin
      r.add_memory(s.mmodels[i]);
    end
    r.run();
    foreach (r.result[i]) begin
      bit          failed[longint];
      int unsigned loads = 0;
      int unsigned count = 0;
      int unsigned op = 0;
      if (found) begin
        break;
      end
      foreach (r.result[i].fails[f]) begin
        lhs_mem_fail_t fail = r.result[i].fails[f];
        failed[fail_key(fail.background, fail.element, fail.addr, fail.op)] = 1'b1;
      end
      foreach (r.result[i].trace[t]) begin
        lhs_mem_op_t e = r.result[i].trace[t];
        if (e.kind == MOP_REPAIR) begin
          loads++;
          continue;
        end
        op = e.step_first ? 0 : op + 1;
        if (loads == 1 && !e.verify && e.kind == MOP_READ
            && failed.exists(fail_key(e.background, e.element, e.addr, op))) begin
          count++;
        end
        n++;
        if (n == longint'(ops)) begin
          last  = e;
          index = i;
          fails = (loads == 1 && !e.verify) ? int'(count) : -1;
          found = 1'b1;
          break;
        end
      end
    end
    tb_check(found && ops != 0, $sformatf("11.11: pause after %0d operations, outside the model's run", ops));
    if (!found || ops == 0) begin
      return;
    end

    read_debug(p, dout);
    tb_info($sformatf("11.11: paused after %0d operations in memory %0d, %s pass, element %0d, address %0h, %0d fails; debug reads memory %0d phase %0d element %0d address %0h fail count %0d",
                      ops, index, last.verify ? "verify" : "first", last.element, last.addr, fails,
                      dout[p + 176 +: 4], dout[p + 216 +: 3], dout[p + 180 +: 3], dout[p + 184 +: 16],
                      dout[p + 200 +: 16]));
    tb_check(dout[p + 176 +: 4] === 4'(index) && dout[p + 216 +: 3] === (last.verify ? 3'd4 : 3'd2),
             $sformatf("11.11: debug memory %0d phase %0d in a pause, expected %0d and %0d", dout[p + 176 +: 4],
                       dout[p + 216 +: 3], index, last.verify ? 4 : 2));
    tb_check(dout[p + 180 +: 3] === 3'(last.element) && dout[p + 184 +: 16] === 16'(last.addr),
             $sformatf("11.11: debug element %0d and step address %0h in a pause, expected %0d and %0h",
                       dout[p + 180 +: 3], dout[p + 184 +: 16], last.element, last.addr));
    if (fails >= 0) begin
      tb_check(dout[p + 200 +: 16] === ((fails > 65535) ? 16'hffff : 16'(fails)),
               $sformatf("11.11: debug fail count %0d in a pause of the first pass, expected %0d",
                         dout[p + 200 +: 16], fails));
    end
  endtask

  static function longint fail_key(background_e background, int unsigned element, int unsigned addr,
                                   int unsigned op);
    return ((longint'(background) * 16 + element) * 65536 + addr) * 16 + op;
  endfunction

  // ===========================================================================
  // MB1: descriptor lengths, 4 KB boundaries and checks
  // ===========================================================================

  // Sessions of 1, 2, 15 and 16 memories with their descriptors starting
  // 64 to 256 bytes below a 4 KB boundary, then a bad field in the last
  // entry of a 16-memory descriptor for every entry rule and in the header
  // for every header rule, and a read error in the last burst. A bad
  // descriptor never touches its partition.
  // Pushes once the command queue has room, so that many sessions can wait
  task launch_queued(lhs_session s);
    logic [31:0] v;
    do begin
      env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
      if (v[4:0] >= QUEUE_DEPTH - 1) begin
        repeat (200) @(posedge env.sys.clk_i);
      end
    end while (v[4:0] >= QUEUE_DEPTH - 1);
    env.launch_prepared(s);
  endtask

  task run_desc();
    int unsigned   counts[4] = '{1, 2, 15, 16};
    lhs_session    good[$];
    lhs_session    bad[$];
    logic [31:0]   v;
    setup_mem();
    env.axi.log_reads = 1'b1;
    env.axi.lat_min   = 5;
    env.axi.lat_max   = 80;
    foreach (counts[i]) begin
      lhs_session s = mem_session(1 + i, small_desc(counts[i], 2), tb_range(4, 8));
      s.page_offset = 64 * (i + 1);
      env.launch(s);
      good.push_back(s);
    end

    // Every rule of MBS-6, each on a partition of its own kind of fault
    for (int k = 1; k <= MDV_LAST; k++) begin
      lhs_mem_desc d = small_desc(16, 2);
      lhs_session  s;
      d.make_violation(lhs_mdesc_violation_e'(k), 15);
      s = mem_session(8 + k % 8, d, 8);
      s.page_offset = 64 * (1 + k % 4);
      env.prepare(s);
      launch_queued(s);
      bad.push_back(s);
    end

    // A logic command on a memory descriptor, a memory command on a logic
    // descriptor
    begin
      lhs_session  s = plain_session(16, 4, 2, 8, CAPTURE_FULL);
      logic [63:0] words[$];
      lhs_mem_desc d = small_desc(2, 2);
      env.prepare(s);
      d.words(words);
      foreach (words[w]) begin
        env.axi.write64(s.desc_addr + 32'(w * 8), words[w]);
      end
      s.exp_status = STATUS_BAD_DESCRIPTOR;
      launch_queued(s);
      bad.push_back(s);
    end
    begin
      lhs_session s = mem_session(17, small_desc(1, 2), 8);
      lhs_session l = plain_session(17, 4, 2, 8, CAPTURE_FULL);
      lhs_desc_t  ld;
      env.prepare(s);
      ld = l.descriptor();
      for (int w = 0; w < DESC_WORDS; w++) begin
        env.axi.write64(s.desc_addr + 32'(w * 8), ld[w*64+:64]);
      end
      s.exp_status = STATUS_BAD_DESCRIPTOR;
      launch_queued(s);
      bad.push_back(s);
    end

    // A read error on the last burst of a 16-memory descriptor
    begin
      lhs_session s = mem_session(18, small_desc(16, 2), 8);
      s.page_offset = 128;
      env.prepare(s);
      env.axi.add_error(s.desc_addr + 32'(33 * 8), s.desc_addr + 32'(33 * 8 + 7), AXI_RESP_SLVERR, 1'b1, 1'b0);
      s.exp_status = STATUS_AXI_ERROR;
      launch_queued(s);
      bad.push_back(s);
    end

    env.wait_records(3000000);
    foreach (good[i]) begin
      check_desc_bursts(good[i]);
    end
    for (int p = 8; p < NUM_PART; p++) begin
      tb_check(env.parts[p].sessions_seen == 0,
               $sformatf("MBS-7: partition %0d was quiesced for a session with a bad descriptor", p));
      tb_check(env.parts[p].collar.ops == 0 && env.parts[p].collar.rep_writes == 0,
               $sformatf("MBS-7: partition %0d saw memory or repair writes without a session", p));
    end
    foreach (bad[i]) begin
      if (bad[i].is_memory()) begin
        env.sb.check_mem_reads(bad[i], $sformatf("bad descriptor session %0d", bad[i].id), 1'b0);
      end
    end
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_BAD_DESCRIPTOR] === 1'b1, "MBS-6: BAD_DESCRIPTOR not set");
  endtask

  // MBS-5: one burst of eight beats at the descriptor, then the rest in
  // address order in bursts of at most 16 beats within a 4 KB page
  function void check_desc_bursts(lhs_session s);
    logic [31:0] lo = s.desc_addr;
    logic [31:0] hi = s.desc_addr + 32'(s.mdesc_words.size() * 8);
    logic [31:0] next;
    int unsigned bursts = 0;
    string       who = $sformatf("MBS-5: descriptor of session %0d at 0x%08h (%0d words)", s.id, lo,
                                 s.mdesc_words.size());
    next = lo;
    foreach (env.axi.read_log[i]) begin
      lhs_axi_burst b = env.axi.read_log[i];
      if (b.addr < lo || b.addr >= hi) begin
        continue;
      end
      if (bursts == 0) begin
        tb_check(b.addr == lo && b.beats == 8, $sformatf("%s: first read 0x%08h of %0d beats", who, b.addr, b.beats));
      end else begin
        tb_check(b.addr == next && b.beats <= AXI_MAX_BURST
                 && (b.addr & 32'hfff) + 32'(b.beats * 8) <= 32'h1000
                 && b.addr + 32'(b.beats * 8) <= ((hi + 32'h3f) & ~32'h3f),
                 $sformatf("%s: read %0d at 0x%08h of %0d beats, expected 0x%08h", who, bursts, b.addr, b.beats,
                           next));
      end
      next = b.addr + 32'(b.beats * 8);
      bursts++;
    end
    tb_check(next >= hi, $sformatf("%s: reads end at 0x%08h", who, next));
  endfunction

  // ===========================================================================
  // MB2: a small ring drained from the interrupt handler alone
  // ===========================================================================

  task run_irq_ring();
    env.ring_size = 4;
    setup_mem();
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 3; i++) begin
        lhs_session m = mem_session(4 * i, small_desc(16, 2), tb_range(4, 8));
        build_memories(m);
        foreach (m.mmodels[k]) begin
          if (tb_chance(40)) begin
            m.mmodels[k].random_faults(1);
          end
        end
        env.launch(m);
        env.launch(plain_session(4 * i + 1, tb_range(4, 12), tb_range(2, 6), tb_range(4, 8),
                                 capture_order_e'(tb_range(0, 3))));
      end
      irq_service(3000000);
    end
    tb_info($sformatf("MB2: %0d interrupt services drained %0d records", irq_services, irq_records));
    tb_check(env.sb.mem_records_checked == 6 * 16,
             $sformatf("MB2: %0d memory records checked, 96 written", env.sb.mem_records_checked));
    tb_check(env.sb.lost.size() == 0, "MB2: a record was lost");
  endtask

  // ===========================================================================
  // MB3: memory sessions with the ring full for a long time
  // ===========================================================================

  // The ring holds two records. The first session's memory records fill
  // it, SESSION_DONE stays clear while only memory records are written, and
  // the session's tokens are released at DONE while its row waits in
  // RECORD. Other memory and logic sessions then end behind the full ring
  // under a small ramp step, and everything is drained at the end.
  task run_ring_full();
    lhs_session  first;
    lhs_session  others[$];
    logic [31:0] v;
    int unsigned tokens;
    env.ring_size = 3;
    env.ramp_step = 60;
    env.sw_hold   = 1'b1;
    for (int i = 0; i < 5; i++) begin
      env.mbase[6 + i] = 20 + 6 * i;
      env.base[12 + i] = 22 + 5 * i;
    end
    setup_mem();
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'h1ff);

    first = mem_session(6, small_desc(6, 3), 4);
    env.launch(first);
    while (!first.ended) begin
      repeat (100) @(posedge env.sys.clk_i);
    end
    repeat (3000) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_PART_STATUS + 12'(6 * 4), v);
    tb_check(v[2:0] == ROW_RECORD, $sformatf("MBS-21: PART_STATUS %08h with the ring full after DONE", v));
    env.apb.rd(lhs_env::R_PART_TOKENS + 12'(6 * 4), v);
    tokens = v[12:0];
    tb_check(tokens == 0, $sformatf("MBS-21: partition 6 holds %0d tokens after DONE", tokens));
    env.read_held_total(tokens);
    tb_check(tokens == 0, $sformatf("MBS-21: HELD_TOTAL %0d after DONE with the ring full", tokens));
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_RECORD_WRITTEN] === 1'b1 && v[lhs_env::IRQ_SESSION_DONE] === 1'b0,
             $sformatf("MBS-24: IRQ_STATUS %08h with only memory records written", v));

    for (int i = 0; i < 4; i++) begin
      lhs_session m = mem_session(7 + i, small_desc(tb_range(2, 5), 3), tb_range(4, 6));
      lhs_session l = plain_session(12 + i, tb_range(8, 20), tb_range(3, 8), 4, CAPTURE_FULL);
      env.launch(m);
      env.launch(l);
      others.push_back(m);
      others.push_back(l);
    end
    foreach (others[i]) begin
      while (!others[i].ended) begin
        repeat (100) @(posedge env.sys.clk_i);
      end
    end
    repeat (20000) @(posedge env.sys.clk_i);
    env.read_held_total(tokens);
    tb_check(tokens == 0, $sformatf("MBS-21: HELD_TOTAL %0d with every session ended behind a full ring", tokens));
    env.sw_hold = 1'b0;
    env.wait_records(3000000);
  endtask

  // ===========================================================================
  // MB4: faulty spare rows and IOs, new and prior
  // ===========================================================================

  task run_spares();
    lhs_mem_desc d = new();
    lhs_session  s;
    lhs_repair_t prior;
    setup_mem();

    // 0: failing row, new spare row 0 faulty, rerun on spare row 1
    // 1: failing IO, new spare IO 0 faulty, rerun on spare IO 1
    // 2: failing row, both spare rows faulty
    // 3: spare row 0 in PRIOR is faulty
    // 4: spare IO 1 in PRIOR is faulty
    // 5: failing row and IO, spare row 0 with one bad cell, spare IO 0 whole
    d.set_count(6);
    d.backgrounds = 4'b0011;
    d.entry[0].set(0, 5, 16, 1, 2, 0, 1);
    d.entry[1].set(1, 5, 16, 0, 0, 2, 2);
    d.entry[2].set(2, 5, 8, 2, 2, 1, 3);
    prior = '0;
    prior.row[0].valid = 1'b1;
    prior.row[0].row   = 16'd3;
    d.entry[3].set(3, 5, 32, 1, 2, 2, 4, prior);
    prior = '0;
    prior.io[1].valid     = 1'b1;
    prior.io[1].bit_index = 6'd5;
    d.entry[4].set(4, 4, 12, 0, 1, 2, 1, prior);
    d.entry[5].set(5, 6, 64, 3, 2, 2, 2);
    s = mem_session(5, d, 6);
    build_memories(s);
    s.mmodels[0].add_fault(lhs_mem_fault::row_fault(9, 1'b0));
    s.mmodels[0].add_fault(lhs_mem_fault::spare_row_whole(0, 1'b1));
    s.mmodels[1].add_fault(lhs_mem_fault::io_fault(3, 1'b1));
    s.mmodels[1].add_fault(lhs_mem_fault::spare_io_cell(0, 17, 1'b0));
    s.mmodels[2].add_fault(lhs_mem_fault::row_fault(2, 1'b1));
    s.mmodels[2].add_fault(lhs_mem_fault::spare_row_whole(0, 1'b0));
    s.mmodels[2].add_fault(lhs_mem_fault::spare_row_whole(1, 1'b1));
    s.mmodels[3].add_fault(lhs_mem_fault::spare_row_cell(0, 1, 7, 1'b1));
    s.mmodels[4].add_fault(lhs_mem_fault::spare_io_whole(1, 1'b1));
    s.mmodels[5].add_fault(lhs_mem_fault::row_fault(4, 1'b1));
    s.mmodels[5].add_fault(lhs_mem_fault::io_fault(33, 1'b0));
    s.mmodels[5].add_fault(lhs_mem_fault::spare_row_cell(0, 2, 60, 1'b0));
    s.mmodels[5].add_fault(lhs_mem_fault::spare_io_whole(0, 1'b1));
    env.launch(s);
    expect_outcome(s, 0, MEM_REPAIRED, "MB4 new spare row");
    expect_outcome(s, 1, MEM_REPAIRED, "MB4 new spare IO");
    expect_outcome(s, 2, MEM_UNREPAIRABLE, "MB4 both spare rows");
    expect_outcome(s, 3, MEM_UNREPAIRABLE, "MB4 prior spare row");
    expect_outcome(s, 4, MEM_UNREPAIRABLE, "MB4 prior spare IO");
    tb_check(s.mref.result[0].record.reruns == 1 && s.mref.result[0].record.bad_spares == 4'b0001,
             $sformatf("MB4: the model gives %s", s.mref.describe(0)));
    for (int i = 0; i < 6; i++) begin
      tb_info($sformatf("MB4 case %0d: %s", i, s.mref.describe(i)));
    end

    // Random faults, spares included, on a second partition
    for (int round = 0; round < 3; round++) begin
      lhs_session r = mem_session(9 + round, small_desc(8, 4), tb_range(4, 10));
      r.mdesc.prior_percent = 50;
      build_memories(r);
      for (int i = 0; i < 8; i++) begin
        r.mdesc.entry[i].spare_rows = tb_range(1, 2);
        r.mdesc.entry[i].spare_ios  = tb_range(1, 2);
        r.mdesc.entry[i].prior      = r.mdesc.entry[i].random_prior();
        r.mmodels[i] = lhs_mem_model::from_entry(r.mdesc.entry[i].entry(), tb_rand64());
        r.mmodels[i].random_faults(tb_range(1, 2), 1'b1);
        if (r.mdesc.entry[i].spare_rows != 0) begin
          r.mmodels[i].add_fault(lhs_mem_fault::spare_row_cell(tb_range(0, r.mdesc.entry[i].spare_rows - 1),
                                                               tb_range(0, r.mmodels[i].mux - 1),
                                                               tb_range(0, r.mmodels[i].width - 1), tb_chance(50)));
        end
      end
      env.launch(r);
    end
    env.wait_records(3000000);
  endtask

  // ===========================================================================
  // March C- against each single fault class
  // ===========================================================================

  // One memory per fault class with repair disabled, so each record shows
  // its fault in FAIL_COUNT and the first fail. A second session puts faults
  // in new and prior spares with repair enabled.
  task run_faults();
    lhs_mem_desc   d = new();
    lhs_session    s;
    lhs_mem_fault  faults[$];
    string         names[$];
    lhs_repair_t   prior;
    setup_mem();
    faults.push_back(lhs_mem_fault::stuck_at(5, 3, 1'b0));                        names.push_back("stuck-at 0");
    faults.push_back(lhs_mem_fault::stuck_at(12, 0, 1'b1));                       names.push_back("stuck-at 1");
    faults.push_back(lhs_mem_fault::transition(7, 2, 1'b1));                      names.push_back("transition up");
    faults.push_back(lhs_mem_fault::transition(30, 5, 1'b0));                     names.push_back("transition down");
    faults.push_back(lhs_mem_fault::coupling_inv(3, 1, 20, 4, 1'b1));             names.push_back("inversion coupling up");
    faults.push_back(lhs_mem_fault::coupling_inv(25, 6, 2, 6, 1'b0));             names.push_back("inversion coupling down");
    faults.push_back(lhs_mem_fault::coupling_idem(4, 2, 9, 2, 1'b1, 1'b0));       names.push_back("idempotent coupling up");
    faults.push_back(lhs_mem_fault::coupling_idem(28, 0, 11, 7, 1'b0, 1'b1));     names.push_back("idempotent coupling down");
    faults.push_back(lhs_mem_fault::decoder_fault(6, DEC_OTHER, 19));             names.push_back("decoder, other word");
    faults.push_back(lhs_mem_fault::decoder_fault(13, DEC_ALSO, 14));             names.push_back("decoder, also a word");
    faults.push_back(lhs_mem_fault::decoder_fault(22, DEC_NONE, 0, 1'b1));        names.push_back("decoder, no word");
    faults.push_back(lhs_mem_fault::row_fault(5, 1'b1));                          names.push_back("whole row");
    faults.push_back(lhs_mem_fault::io_fault(6, 1'b0));                           names.push_back("whole IO");
    d.set_count(faults.size());
    d.repair = 1'b0;
    for (int i = 0; i < faults.size(); i++) begin
      d.entry[i].set(i, 5, 8, i % 3, 1, 1, 1 + i % 4);
    end
    s = mem_session(2, d, 4);
    build_memories(s);
    foreach (faults[i]) begin
      s.mmodels[i].add_fault(faults[i]);
    end
    env.launch(s);
    foreach (faults[i]) begin
      tb_check(s.mref.result[i].record.fail_count != 0 && s.mref.result[i].record.outcome == MEM_FAIL,
               $sformatf("March C- does not detect the %s fault in the model: %s", names[i], s.mref.describe(i)));
      tb_info($sformatf("fault class %s: %s", names[i], s.mref.describe(i)));
    end

    // Spares: a new spare row and a new spare IO that fail the verify pass,
    // a PRIOR spare row and a PRIOR spare IO that fail
    d = new();
    d.set_count(4);
    d.entry[0].set(0, 5, 8, 1, 2, 0, 2);
    d.entry[1].set(1, 5, 8, 0, 0, 2, 3);
    prior = '0;
    prior.row[1].valid = 1'b1;
    prior.row[1].row   = 16'd6;
    d.entry[2].set(2, 5, 8, 1, 2, 0, 1, prior);
    prior = '0;
    prior.io[0].valid     = 1'b1;
    prior.io[0].bit_index = 6'd2;
    d.entry[3].set(3, 5, 8, 0, 0, 2, 4, prior);
    s = mem_session(3, d, 4);
    build_memories(s);
    s.mmodels[0].add_fault(lhs_mem_fault::stuck_at(9, 1, 1'b1));
    s.mmodels[0].add_fault(lhs_mem_fault::spare_row_cell(0, 1, 4, 1'b0));
    s.mmodels[1].add_fault(lhs_mem_fault::stuck_at(17, 6, 1'b0));
    s.mmodels[1].add_fault(lhs_mem_fault::spare_io_cell(0, 21, 1'b1));
    s.mmodels[2].add_fault(lhs_mem_fault::spare_row_cell(1, 0, 3, 1'b1));
    s.mmodels[3].add_fault(lhs_mem_fault::spare_io_cell(0, 8, 1'b0));
    env.launch(s);
    expect_outcome(s, 0, MEM_REPAIRED, "fault in a new spare row");
    expect_outcome(s, 1, MEM_REPAIRED, "fault in a new spare IO");
    expect_outcome(s, 2, MEM_UNREPAIRABLE, "fault in a PRIOR spare row");
    expect_outcome(s, 3, MEM_UNREPAIRABLE, "fault in a PRIOR spare IO");
    env.wait_records(3000000);
  endtask

  // ===========================================================================
  // Repair disabled, memories with no spares, PRIOR repair words
  // ===========================================================================

  // PRIOR in mem_prior replaces a whole failing row of memories 1 and 2,
  // which must then pass. With repair disabled, or with no spares, some
  // memory must fail. Each is asserted from the model and from the records.
  task run_repair_modes();
    lhs_session  sessions[$];
    int unsigned first_slot;
    setup_mem();
    first_slot = env.ring_tail;
    for (int k = 0; k < 3; k++) begin
      lhs_mem_desc d = small_desc(6, 5);
      lhs_session  s;
      d.backgrounds = 4'b1001;
      case (name)
        "mem_repair_off": d.repair = 1'b0;
        "mem_no_spares": begin
          foreach (d.entry[i]) begin
            d.entry[i].spare_rows = 0;
            d.entry[i].spare_ios  = 0;
          end
        end
        default: begin
          foreach (d.entry[i]) begin
            d.entry[i].spare_rows = 2;
            d.entry[i].spare_ios  = 2;
            d.entry[i].prior      = d.entry[i].random_prior();
          end
          for (int i = 1; i <= 2; i++) begin
            d.entry[i].prior.row[0].valid = 1'b1;
            d.entry[i].prior.row[0].row   = MEM_ADDR_W'(tb_range(0, d.entry[i].rows() - 1));
            if (d.entry[i].prior.row[1].row == d.entry[i].prior.row[0].row) begin
              d.entry[i].prior.row[1] = '0;
            end
          end
        end
      endcase
      s = mem_session(4 + 5 * k, d, tb_range(4, 12));
      build_memories(s);
      foreach (s.mmodels[i]) begin
        if (name == "mem_prior" && i inside {1, 2}) begin
          // A whole row that PRIOR already replaces, and no other fault
          s.mmodels[i].add_fault(lhs_mem_fault::row_fault(s.mdesc.entry[i].prior.row[0].row, i == 1));
        end else if (i != 0) begin
          s.mmodels[i].random_faults(tb_range(1, 2));
        end
      end
      env.launch(s);
      sessions.push_back(s);
      for (int i = 1; i < 6; i++) begin
        tb_info($sformatf("%s session %0d: %s", name, k, s.mref.describe(i)));
        if (name == "mem_repair_off") begin
          tb_check(s.mref.result[i].record.outcome inside {MEM_PASS, MEM_FAIL},
                   "repair disabled: the model repairs a memory");
        end
        if (name == "mem_no_spares") begin
          tb_check(s.mref.result[i].record.outcome inside {MEM_PASS, MEM_UNREPAIRABLE},
                   "no spares: the model repairs a memory");
        end
        if (name == "mem_prior" && i <= 2) begin
          expect_outcome(s, i, MEM_PASS, "row replaced by PRIOR");
        end
      end
    end
    env.wait_records(3000000);

    // Outcomes as the records give them
    foreach (sessions[k]) begin
      lhs_session      s = sessions[k];
      lhs_mem_record_t recs[$];
      int unsigned     model_bad = 0;
      int unsigned     seen_bad = 0;
      mem_outcome_e    bad = (name == "mem_repair_off") ? MEM_FAIL : MEM_UNREPAIRABLE;
      ring_mem_records(s, first_slot, recs);
      tb_check(recs.size() == s.mdesc.count,
               $sformatf("%s session %0d: %0d memory records, %0d memories", name, k, recs.size(), s.mdesc.count));
      if (recs.size() != s.mdesc.count) begin
        continue;
      end
      foreach (recs[i]) begin
        model_bad += (s.mref.result[i].record.outcome == bad);
        seen_bad  += (recs[i].index == i && recs[i].outcome == bad);
      end
      if (name == "mem_prior") begin
        for (int i = 1; i <= 2; i++) begin
          tb_check(recs[i].index == i && recs[i].outcome == MEM_PASS && recs[i].fail_count == 0
                   && recs[i].repair == s.mdesc.entry[i].prior,
                   $sformatf("mem_prior session %0d: memory %0d, whose failing row PRIOR replaces, recorded %s with %0d fails and repair %012h, PRIOR %012h",
                             k, i, recs[i].outcome.name(), recs[i].fail_count, recs[i].repair,
                             s.mdesc.entry[i].prior));
        end
      end else begin
        tb_info($sformatf("%s session %0d: %0d memories %s in the model, %0d in the records", name, k, model_bad,
                          bad.name(), seen_bad));
        tb_check(model_bad != 0 && seen_bad == model_bad,
                 $sformatf("%s session %0d: %0d memories %s in the model and %0d in the records, at least one expected",
                           name, k, model_bad, bad.name(), seen_bad));
      end
    end
  endtask

  // Memory records of a session's partition in the ring from slot first on,
  // read back from memory once every record has been drained. The test
  // runs one session per partition and writes fewer records than the ring
  // holds.
  function void ring_mem_records(lhs_session s, int unsigned first, output lhs_mem_record_t recs[$]);
    recs.delete();
    for (int slot = first; slot < int'(env.ring_tail) && recs.size() < s.mdesc.count; slot++) begin
      lhs_record_t rec;
      logic [31:0] a = env.ring_base + 32'(slot * RECORD_BYTES);
      for (int b = 0; b < RECORD_BEATS; b++) begin
        rec[b*64+:64] = env.axi.read64(a + 32'(b * 8));
      end
      if (rec.part == s.part) begin
        recs.push_back(lhs_mem_record_t'(rec));
      end
    end
  endfunction

  // ===========================================================================
  // Geometry: widths, latencies, column mux, sizes and address orders
  // ===========================================================================

  task run_geometry();
    int unsigned shapes[8][4] = '{
      '{1, 1, 0, 1},  // two words, width 1
      '{1, 64, 1, 4}, // two words, mux 2, width 64, latency 4
      '{6, 1, 3, 4},  // mux 8, width 1
      '{7, 64, 3, 1}, // mux 8, width 64
      '{5, 33, 0, 2},
      '{4, 7, 2, 3},
      '{8, 64, 0, 4},
      '{3, 2, 3, 1}
    };
    setup_mem();
    for (int order = 0; order < 2; order++) begin
      lhs_mem_desc d = new();
      lhs_session  s;
      d.set_count(8);
      d.order       = order;
      d.backgrounds = order ? 4'b1100 : 4'b0011;
      foreach (shapes[i]) begin
        d.entry[i].set(i + 4 * order, shapes[i][0], shapes[i][1], shapes[i][2], 2, 2, shapes[i][3]);
      end
      s = mem_session(6 + order, d, 4 + 4 * order);
      build_memories(s);
      foreach (s.mmodels[i]) begin
        lhs_mem_model m = s.mmodels[i];
        m.add_fault(lhs_mem_fault::stuck_at(m.words - 1, m.width - 1, 1'b1));
        if (m.words > 4) begin
          m.add_fault(lhs_mem_fault::coupling_inv(1, 0, m.words - 2, 0, 1'b1));
        end
      end
      env.launch(s);
    end
    env.wait_records(4000000);
  endtask

  // The largest memory, 65,536 words of 64 bits, under (w0) (r0, w1) (r1)
  // in row-fast order, with repair disabled so one pass runs
  task run_large();
    lhs_mem_desc d = new();
    lhs_session  s;
    setup_mem();
    d.set_count(1);
    d.entry[0].set(11, 16, 64, 3, 2, 2, 4);
    d.elements = 3;
    foreach (d.elem[e]) begin
      d.elem[e] = '0;
    end
    d.elem[0] = lhs_mem_desc::make_elem(1'b0, "w0");
    d.elem[1] = lhs_mem_desc::make_elem(1'b0, "r0w1");
    d.elem[2] = lhs_mem_desc::make_elem(1'b1, "r1");
    d.order   = 1'b1;
    d.repair  = 1'b0;
    s = mem_session(20, d, 4);
    build_memories(s);
    s.mmodels[0].add_fault(lhs_mem_fault::stuck_at(16'hfffe, 63, 1'b0));
    s.mmodels[0].add_fault(lhs_mem_fault::row_fault(4097, 1'b1));
    env.watchdog_cycles = 2000000;
    env.launch(s);
    expect_outcome(s, 0, MEM_FAIL, "largest memory");
    env.wait_records(1500000);
  endtask

  // ===========================================================================
  // MB5: abort and engine reset at each phase of a repair
  // ===========================================================================

  // One memory whose row 9 fails, repaired by a spare row, so the engine
  // sends REPAIR, loads the new word and verifies it. Software aborts are
  // requested from some operations before the end of the first pass to the
  // verify pass. Engine resets are placed to the cycle: between the first
  // pass and the write, inside the write cycle (mid-cycle and just before its
  // closing edge), after it, and in the verify pass. Each session ends with
  // its abort status, its record reports the word that it loaded and never
  // verified, and the collar never sees a repair write cut short.
  localparam int unsigned REPAIR_PART = 13;

  // Phases reached by software aborts (0) and engine resets (1): before the
  // new word was written, loaded and unverified, inside the verify pass
  int unsigned phases[2][3];

  // Abort latency from the ABORT write to stop_i at the memory BIST unit,
  // measured on the software aborts
  time         abort_latency;

  task run_repair_abort();
    int signed   sw_points[$] = '{-40, -20, -10, -4, 0, 4, 12, 100};
    int unsigned rst_points = 7;
    lhs_mem_unit_log::enabled = 1'b1;
    setup_mem();
    foreach (sw_points[i]) begin
      repair_abort_case(1'b0, sw_points[i]);
    end
    repair_abort_in_write();
    for (int k = 0; k < rst_points; k++) begin
      repair_abort_case(1'b1, k);
    end
    for (int how = 0; how < 2; how++) begin
      tb_info($sformatf("MB5: %s ended before the new word was written %0d times, with it loaded and unverified %0d times, inside the verify pass %0d times",
                        how ? "engine resets" : "software aborts", phases[how][0], phases[how][1], phases[how][2]));
    end
    tb_check(phases[0][0] != 0 && phases[0][2] != 0,
             "MB5: no software abort before the new word was written, or none in the verify pass");
    tb_check(phases[1][0] != 0 && phases[1][1] != 0 && phases[1][2] != 0,
             "MB5: a phase of the repair was never hit by an engine reset");

    // The partition serves a full session afterwards
    begin
      lhs_session s = repair_session();
      env.launch(s);
      env.wait_records(1000000);
    end
  endtask

  function lhs_session repair_session();
    lhs_mem_desc d = one_memory(6, 5, 16, 0, 2, 1, 2);
    lhs_session  s = mem_session(REPAIR_PART, d, 4);
    build_memories(s);
    s.mmodels[0].add_fault(lhs_mem_fault::row_fault(9, 1'b1));
    return s;
  endfunction

  // how 0: software abort requested point operations after the end of the
  // first pass (before it when negative). how 1: engine reset at place
  // point of the list above.
  task repair_abort_case(bit how, int point);
    lhs_session           s = repair_session();
    virtual lhs_tb_mem_if mv = env.parts[REPAIR_PART].mvif;
    lhs_mem_collar        collar = env.parts[REPAIR_PART].collar;
    lhs_repair_t          prior;
    int unsigned          first_ops;
    int unsigned          rep_before;
    int unsigned          new_writes;
    int unsigned          collar_errors;
    longint unsigned      verify_ops;
    logic [31:0]          v;
    s.want_status = how ? STATUS_ENGINE_RESET : STATUS_SOFTWARE_ABORT;
    env.launch(s);
    expect_outcome(s, 0, MEM_REPAIRED, "MB5");
    prior     = s.mdesc.entry[0].prior;
    first_ops = s.mref.result[0].first_pass_ops;
    while (!s.started) begin
      @(posedge env.parts[REPAIR_PART].vif.clk_i);
    end
    rep_before = collar.rep_q.size();

    if (!how) begin
      time t_call;
      lhs_mem_unit_log l;
      wait_session_ops(s, int'(first_ops) + point);
      t_call = $time;
      env.sw_abort(REPAIR_PART);
      l = lhs_mem_unit_log::find(s.mdesc);
      while (l != null && !l.stopped && !s.ended) begin
        @(posedge mv.clk_i);
      end
      if (l != null && l.stopped) begin
        abort_latency = l.stop_t - t_call;
      end
    end else begin
      collar_errors = collar.errors;
      case (point)
        0, 1: begin
          // One and three cycles after the last operation of the first pass
          wait_session_ops(s, first_ops);
          repeat ((point == 0) ? 1 : 3) @(posedge mv.clk_i);
          #(100);
        end
        2, 3: begin
          // Inside the cycle that writes the new word. The reset drops
          // mem_en_o at once and the write ends at the next edge (MBS-3,
          // MBS-4).
          wait_new_write(mv, prior);
          #((point == 2) ? 700 : 1500);
        end
        4, 5: begin
          // After the write
          wait_new_write(mv, prior);
          repeat ((point == 4) ? 1 : 4) @(posedge mv.clk_i);
          #(200);
        end
        default: begin
          // Deep in the verify pass
          wait_session_ops(s, first_ops + 150);
          #(300);
        end
      endcase
      env.sys.part_rst_n[REPAIR_PART] = 1'b0;
      if (point inside {2, 3}) begin
        #(1);
        tb_check(mv.mem_en_o === 1'b0 && mv.rep_we_o === 1'b1,
                 $sformatf("MB5: engine reset at %0d is not in the cycle of the repair write, test set-up", point));
      end
      repeat (12) @(posedge env.sys.part_clk_i[REPAIR_PART]);
      env.sys.part_rst_n[REPAIR_PART] <= 1'b1;
      @(posedge env.sys.part_clk_i[REPAIR_PART]);
      @(posedge env.sys.part_clk_i[REPAIR_PART]);
      tb_check(mv.mem_en_o === 1'b0 && mv.rep_we_o === 1'b0,
               "MBS-4: memory or repair output in the first cycles after an engine reset");
      tb_check(collar.errors == collar_errors,
               $sformatf("MB5: the collar reported %0d errors around the engine reset at %0d, the last: %s",
                         collar.errors - collar_errors, point, collar.last_error));
    end
    env.wait_records(1000000);

    // Phase reached, from the collar
    new_writes = 0;
    for (int k = rep_before; k < collar.rep_q.size(); k++) begin
      new_writes += (collar.rep_q[k].data[REPAIR_W-1:0] != prior);
    end
    verify_ops = env.parts[REPAIR_PART].steps.ops - s.base_mem_ops;
    verify_ops = (verify_ops > first_ops) ? verify_ops - first_ops : 0;
    if (new_writes == 0) begin
      phases[how][0]++;
    end else if (verify_ops == 0) begin
      phases[how][1]++;
    end else begin
      phases[how][2]++;
    end
    tb_info($sformatf("MB5 %s at %0d: status %0d, %0d new repair writes, %0d verify operations",
                      how ? "engine reset" : "software abort", point, s.seen_status, new_writes, verify_ops));
    if (new_writes != 0) begin
      tb_check(collar.memory(6).repair != prior,
               "MBS-17: the loaded repair word did not stay in the partition after the abort");
    end

    // Held, then released for the next case
    repeat (600) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[REPAIR_PART] === 1'b1, $sformatf("MB5: partition %0d not held after the abort", REPAIR_PART));
    env.sw_release(REPAIR_PART);
    repeat (2000) @(posedge env.sys.clk_i);
  endtask

  // MBS-17: a software abort whose ABORT reaches the memory BIST unit in
  // the cycle of the new word's repair write. A whole session first gives
  // the port times of its operations and of that write. Each try then aborts
  // from an operation of the first pass, corrects its delay by the cycles it
  // missed by, and ends like the other cases. The collar must see the write
  // whole or not at all, and the word in the partition must match.
  time         port_op_t[$];
  time         port_write_t;
  bit          port_write_seen;

  task automatic watch_repair_port(lhs_session s, lhs_repair_t prior);
    virtual lhs_tb_mem_if mv = env.parts[s.part].mvif;
    port_op_t.delete();
    port_write_seen = 1'b0;
    while (!s.started) begin
      @(posedge mv.clk_i);
    end
    while (!s.ended) begin
      @(posedge mv.clk_i);
      if (mv.mem_en_o === 1'b1 && (mv.mem_we_o === 1'b1 || mv.mem_re_o === 1'b1)) begin
        port_op_t.push_back($time);
      end
      if (!port_write_seen && mv.rep_we_o === 1'b1 && lhs_repair_t'(mv.rep_data_o) != prior) begin
        port_write_seen = 1'b1;
        port_write_t    = $time;
      end
    end
  endtask

  task repair_abort_in_write();
    virtual lhs_tb_mem_if mv = env.parts[REPAIR_PART].mvif;
    lhs_mem_collar        collar = env.parts[REPAIR_PART].collar;
    lhs_session           s;
    lhs_repair_t          prior;
    time                  period;
    time                  t0;
    time                  to_write;
    time                  delay;
    int unsigned          anchor;
    int unsigned          first_ops;
    bit                   hit = 1'b0;
    logic [31:0]          v;

    @(posedge mv.clk_i);
    t0 = $time;
    @(posedge mv.clk_i);
    period = $time - t0;

    // Whole session for the times
    s = repair_session();
    prior = s.mdesc.entry[0].prior;
    env.launch(s);
    fork
      watch_repair_port(s, prior);
    join_none
    env.wait_records(1000000);
    first_ops = s.mref.result[0].first_pass_ops;
    tb_check(port_write_seen && port_op_t.size() > first_ops,
             "MB5: no new repair write after the first pass of a whole session, test set-up");
    if (!port_write_seen || port_op_t.size() <= first_ops) begin
      return;
    end
    anchor = first_ops;
    while (anchor > 1 && port_write_t - port_op_t[anchor - 1] < abort_latency + 20 * period) begin
      anchor--;
    end
    to_write = port_write_t - port_op_t[anchor - 1];
    delay    = (to_write > abort_latency) ? to_write - abort_latency : 0;
    tb_info($sformatf("MB5: new word written %0d cycles after the last first-pass operation, abort latency %0d cycles, anchor at operation %0d",
                      (port_write_t - port_op_t[first_ops - 1]) / period, abort_latency / period, anchor));

    for (int attempt = 0; attempt < 12 && !hit; attempt++) begin
      lhs_mem_unit_log l;
      int unsigned     rep_before;
      int unsigned     errors_before;
      int unsigned     new_writes;
      repair_msg_t     word;
      time             t_anchor;
      time             t_call;
      time             t_write;
      longint          diff;
      int              miss;

      s = repair_session();
      s.want_status = STATUS_SOFTWARE_ABORT;
      env.launch(s);
      fork
        watch_repair_port(s, prior);
      join_none
      while (!s.started) begin
        @(posedge mv.clk_i);
      end
      rep_before    = collar.rep_q.size();
      errors_before = collar.errors;
      while (port_op_t.size() < anchor && !s.ended) begin
        @(posedge mv.clk_i);
      end
      if (s.ended) begin
        tb_error("MB5: session ended before the abort, test set-up");
        break;
      end
      t_anchor = port_op_t[anchor - 1];
      if ($time < t_anchor + delay) begin
        #(t_anchor + delay - $time);
      end
      t_call = $time;
      env.sw_abort(REPAIR_PART);
      env.wait_records(1000000);

      l       = lhs_mem_unit_log::find(s.mdesc);
      t_write = port_write_seen ? port_write_t : t_anchor + to_write;
      if (l == null || !l.stopped) begin
        tb_error("MB5: stop_i never seen at the memory BIST unit after the abort");
        break;
      end
      diff = longint'(l.stop_t) - longint'(t_write);
      miss = int'((diff + ((diff >= 0) ? longint'(period / 2) : -longint'(period / 2))) / longint'(period));
      new_writes = 0;
      word       = s.mref.messages[0];
      for (int k = rep_before; k < collar.rep_q.size(); k++) begin
        if (collar.rep_q[k].data[REPAIR_W-1:0] != prior) begin
          new_writes++;
          tb_check(collar.rep_q[k].id == 6 && collar.rep_q[k].data[REPAIR_W-1:0] == word.word,
                   $sformatf("MBS-17: repair write %0d:%012h around the abort, the model's word %012h", collar.rep_q[k].id,
                             collar.rep_q[k].data[REPAIR_W-1:0], word.word));
        end
      end
      tb_info($sformatf("MB5 abort try %0d: stop_i %0d cycles %s the new word's write (%s), abort latency %0d cycles, %0d new repair writes, status %0d",
                        attempt, (miss < 0) ? -miss : miss, (miss < 0) ? "before" : "after",
                        port_write_seen ? "seen" : "expected", (l.stop_t - t_call) / period, new_writes,
                        s.seen_status));
      if (miss == 0) begin
        hit = 1'b1;
        tb_check(port_op_t.size() != 0 && l.last_op_t == port_op_t[$],
                 "MB5: the unit's last operation and the port's fall in different cycles, test set-up");
        tb_check(collar.errors == errors_before,
                 $sformatf("MBS-17: the collar reported %0d errors around an abort in the cycle of the repair write, the last: %s",
                           collar.errors - errors_before, collar.last_error));
        tb_check(new_writes <= 1, $sformatf("MBS-17: %0d new repair writes for one word", new_writes));
        tb_check(collar.memory(6).repair == ((new_writes != 0) ? word.word : prior),
                 $sformatf("MBS-17: repair register %012h after an abort in the cycle of the write, %0d writes seen",
                           collar.memory(6).repair, new_writes));
        phases[0][(new_writes == 0) ? 0 : 1]++;
      end else begin
        diff  = longint'(delay) - longint'(miss) * longint'(period);
        delay = (diff > 0) ? time'(diff) : 0;
      end

      // Held, then released for the next try
      repeat (600) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
      tb_check(v[REPAIR_PART] === 1'b1, $sformatf("MB5: partition %0d not held after the abort", REPAIR_PART));
      env.sw_release(REPAIR_PART);
      repeat (2000) @(posedge env.sys.clk_i);
    end
    tb_check(hit, "MB5: no software abort reached the memory BIST unit in the cycle of the new word's write in 12 tries");
  endtask

  task wait_session_ops(lhs_session s, int target);
    int unsigned n = 0;
    while (int'(env.parts[s.part].steps.ops - s.base_mem_ops) < target && n < 400000 && s.t_record == 0
           && !s.ended) begin
      @(posedge env.parts[s.part].vif.clk_i);
      n++;
    end
  endtask

  // Returns in the cycle in which rep_we_o writes a word other than PRIOR,
  // just after the edge that starts it
  task wait_new_write(virtual lhs_tb_mem_if mv, lhs_repair_t prior);
    int unsigned n = 0;
    forever begin
      @(posedge mv.clk_i);
      #(20);
      if (mv.rep_we_o === 1'b1 && lhs_repair_t'(mv.rep_data_o) != prior) begin
        return;
      end
      n++;
      if (n > 400000) begin
        tb_error("MB5: the new repair word was never written");
        return;
      end
    end
  endtask

  // ===========================================================================
  // MB6: throttle and pause at every point of an address step
  // ===========================================================================

  localparam int unsigned CUT_PART = 10;
  localparam time         PART_PS  = 1660;

  // Port log of the victim: time of every operation
  time         op_t[$];
  bit          op_log_on;

  task log_ops(virtual lhs_tb_mem_if mv);
    forever begin
      @(posedge mv.clk_i);
      if (op_log_on && (mv.mem_we_o === 1'b1 || mv.mem_re_o === 1'b1)) begin
        op_t.push_back($time);
      end
    end
  endtask

  // Six-operation steps at divider 8 last 12 cycles, at divider 4 six and at
  // divider 16 24. A cut is requested at each cycle of a step: to a budget
  // that fits the session at divider 16 (a throttle) and to one below it (a
  // pause). At divider 16 nothing can be throttled, so only pauses are cut.
  // Latency runs from the request to the first step at the new rate, or to
  // the last operation before a pause. While paused, mem_en_o stays high
  // with no operation (MBS-16). The rate point after each arrival at the
  // memory BIST unit, and every operation before it, must come within 13
  // cycles of the arrival (MBS-15), owed idle cycles or not.
  task run_step_cuts();
    lhs_mem_desc          d = new();
    lhs_session           s;
    int unsigned          target;
    int unsigned          step_len;
    virtual lhs_tb_mem_if mv = env.parts[CUT_PART].mvif;
    real                  worst;
    int unsigned          cuts;
    int unsigned          kinds;
    if (!$value$plusargs("TARGET=%d", target)) begin
      target = 8;
    end
    kinds = (target == DIV_MAX) ? 1 : 2;
    lhs_mem_unit_log::enabled = 1'b1;
    step_len = (6 * target + 3) / 4;
    env.mbase[CUT_PART] = 200;
    env.level_budget[0] = 100;
    env.level_budget[1] = 260;
    env.sb.strict_timing = 1'b0;
    setup_mem();

    d.set_count(1);
    d.entry[0].set(2, 10, 8, 1, 1, 1, 3);
    d.elements = 4;
    foreach (d.elem[e]) begin
      d.elem[e] = '0;
    end
    d.elem[0] = lhs_mem_desc::make_elem(1'b0, "w0");
    d.elem[1] = lhs_mem_desc::make_elem(1'b0, "r0w1r1w0r0w1");
    d.elem[2] = lhs_mem_desc::make_elem(1'b1, "r1w0r0w1r1w0");
    d.elem[3] = lhs_mem_desc::make_elem(1'b0, "r0");
    d.backgrounds = 4'b0001;
    s = mem_session(CUT_PART, d, target);
    build_memories(s);
    s.mmodels[0].add_fault(lhs_mem_fault::stuck_at(100, 3, 1'b1));
    env.launch(s);
    fork
      log_ops(mv);
    join_none

    worst = 0.0;
    cuts  = 0;
    rate_point_worst = 0;
    rate_arrivals    = 0;
    for (int pause = 2 - kinds; pause < 2; pause++) begin
      for (int o = 0; o < int'(step_len); o++) begin
        real lat;
        bit  ok;
        wait_steady(target, s, ok);
        if (!ok) begin
          break;
        end
        step_cut(o, pause, s, lat);
        if (lat < 0) begin
          break;
        end
        cuts++;
        if (lat > worst) begin
          worst = lat;
        end
      end
    end
    tb_info($sformatf("MB6 cut latency: worst %0.1f partition cycles over %0d cuts at every cycle of a %0d-cycle step (divider %0d), limit 64",
                      worst, cuts, step_len, target));
    tb_info($sformatf("MBS-15: %0d arrivals at the memory BIST unit, longest wait to the rate point %0d cycles, limit %0d",
                      rate_arrivals, rate_point_worst, RATE_POINT_MAX));
    tb_check(cuts == kinds * step_len, $sformatf("MB6: %0d of %0d cuts were made before the session ended", cuts,
                                                 kinds * step_len));
    tb_check(rate_arrivals >= cuts, $sformatf("MBS-15: %0d rate arrivals seen at the unit for %0d cuts", rate_arrivals,
                                              cuts));
    tb_check(worst <= 64.0, $sformatf("MB6: active cost above the budget %0.1f partition cycles after a cut", worst));

    // Each cut throttles or pauses the session once (MBS-22)
    env.sb.expect_throttles(s, cuts);
    env.wait_records(3000000);
  endtask

  // MBS-15 at the memory BIST unit for the arrivals since time t. A pause
  // must leave no operation after its rate point.
  localparam int unsigned RATE_POINT_MAX = 13;
  int unsigned rate_point_worst;
  int unsigned rate_arrivals;

  function void check_rate_points(lhs_session s, time t, int unsigned o, bit pause);
    lhs_mem_unit_log     l = lhs_mem_unit_log::find(s.mdesc);
    lhs_mem_rate_arrival found[$];
    string               who = $sformatf("%s requested %0d cycles into a step", pause ? "pause" : "throttle", o);
    if (l == null) begin
      tb_error("MBS-15: no memory BIST unit log for the session, test set-up");
      return;
    end
    l.arrivals_after(t, found);
    tb_check(found.size() != 0, $sformatf("MBS-15: no %s reached the memory BIST unit", who));
    foreach (found[i]) begin
      lhs_mem_rate_arrival a = found[i];
      rate_arrivals++;
      tb_check(a.taken && a.taken_at - a.arrive <= RATE_POINT_MAX,
               $sformatf("MBS-15: %s arrived at the unit at cycle %0d and was %s", who, a.arrive,
                         a.taken ? $sformatf("taken %0d cycles later", a.taken_at - a.arrive) : "never taken"));
      tb_check(!a.op_seen || a.last_op - a.arrive <= RATE_POINT_MAX,
               $sformatf("MBS-15: %s arrived at cycle %0d, last operation before its rate point %0d cycles later",
                         who, a.arrive, a.last_op - a.arrive));
      tb_info($sformatf("MBS-15: %s reached the unit, rate point %0d cycles later, last operation %0s", who,
                        a.taken_at - a.arrive,
                        a.op_seen ? $sformatf("%0d cycles later", a.last_op - a.arrive) : "none after the arrival"));
      if (a.taken && int'(a.taken_at - a.arrive) > int'(rate_point_worst)) begin
        rate_point_worst = a.taken_at - a.arrive;
      end
    end
  endfunction

  // Position of the last operation sampled within its six-operation step,
  // or -1 outside the six-operation elements. A pass of one background is
  // W writes, 6 W, 6 W, then W reads.
  function int step_position(lhs_session s);
    longint unsigned words = s.mdesc.entry[0].words();
    longint unsigned done  = env.parts[CUT_PART].steps.ops - s.base_mem_ops;
    longint unsigned pos;
    if (done == 0) begin
      return -1;
    end
    pos = (done - 1) % (14 * words);
    if (pos < words || pos >= 13 * words) begin
      return -1;
    end
    return int'((pos - words) % 6);
  endfunction

  // Waits until the session runs its six-operation steps at its target:
  // whole steps of the target's length, or operations on every cycle at
  // divider 4
  task automatic wait_steady(int unsigned target, lhs_session s, output bit ok);
    lhs_mem_steps st = env.parts[CUT_PART].steps;
    int unsigned  good = 0;
    while (good < 8 && s.t_record == 0 && !s.ended) begin
      @(posedge env.parts[CUT_PART].vif.clk_i);
      if (target == DIV_MIN) begin
        good = (st.burst_ops > 24 && st.last_op == env.parts[CUT_PART].cycle && step_position(s) >= 0) ? good + 1 : 0;
      end else begin
        good = (st.have_step && st.step_ops == 6 && st.step_len == (6 * target + 3) / 4 && !st.step_ended
                && step_position(s) >= 0) ? good + 1 : 0;
      end
    end
    ok = good >= 8;
  endtask

  // One cut o cycles after the first operation of a step, then the budget
  // back. Gives the latency in partition cycles, or -1 when the session
  // ended first.
  task automatic step_cut(int unsigned o, bit pause, lhs_session s, output real lat);
    virtual lhs_tb_mem_if mv = env.parts[CUT_PART].mvif;
    time                  t_r;
    time                  t_fit;
    int unsigned          first;
    int unsigned          quiet;
    bit                   found;

    // The edge after the first operation of a step
    do begin
      @(posedge mv.clk_i);
      #(1);
    end while (step_position(s) != 0 && !s.ended);
    if (s.ended) begin
      lat = -1;
      return;
    end
    repeat (o) @(posedge mv.clk_i);
    op_t.delete();
    op_log_on = 1'b1;
    fork
      env.pwr.request(pause ? 0 : 1);
    join_none
    @(posedge env.pwr.vif.req);
    t_r = $time;
    wait (env.pwr.in_request == 1'b0);
    repeat (300) @(posedge mv.clk_i);

    // MBS-16: a paused session keeps mem_en_o with no operation
    if (pause) begin
      quiet = 0;
      repeat (100) begin
        @(posedge mv.clk_i);
        quiet += (mv.mem_en_o === 1'b1 && mv.mem_we_o !== 1'b1 && mv.mem_re_o !== 1'b1);
      end
      tb_check(quiet == 100, $sformatf("MBS-16: mem_en_o low or an operation in %0d of 100 paused cycles",
                                       100 - quiet));
    end
    op_log_on = 1'b0;

    // Steps after the request, from the operation log
    first = 0;
    while (first < op_t.size() && op_t[first] < t_r) begin
      first++;
    end
    found = 1'b0;
    t_fit = t_r;
    if (pause) begin
      // The last operation before the long gap
      for (int i = 0; i + 1 < op_t.size(); i++) begin
        if (op_t[i + 1] - op_t[i] > 60 * PART_PS) begin
          t_fit = op_t[i] + PART_PS;
          found = 1'b1;
          break;
        end
      end
      if (!found && op_t.size() != 0) begin
        t_fit = op_t[$] + PART_PS;
        found = 1'b1;
      end
    end else begin
      // The first step whose operations sit 4 cycles apart or more, as only
      // divider 16 gives for six operations: ceil(6 x 16 / 4) = 24 cycles
      for (int i = (first > 0) ? first : 1; i + 6 < op_t.size(); i++) begin
        if (op_t[i] - op_t[i - 1] > 2 * PART_PS && op_t[i + 6] - op_t[i] >= 23 * PART_PS) begin
          t_fit = op_t[i];
          found = 1'b1;
          break;
        end
      end
    end
    tb_check(found, $sformatf("MB6: no %s seen after the cut at cycle %0d of a step", pause ? "pause" : "throttle", o));
    lat = (t_fit > t_r) ? real'(t_fit - t_r) / real'(PART_PS) : 0.0;
    check_rate_points(s, t_r, o, pause);

    // The port's last operation against the pause's arrival at the unit,
    // whose operations reach the port in the same cycle
    if (pause && found) begin
      lhs_mem_unit_log     l = lhs_mem_unit_log::find(s.mdesc);
      lhs_mem_rate_arrival arrived[$];
      if (l != null) begin
        l.arrivals_after(t_r, arrived);
      end
      if (arrived.size() != 0) begin
        real wait_cycles = (t_fit - PART_PS > arrived[0].arrive_t)
                           ? real'(t_fit - PART_PS - arrived[0].arrive_t) / real'(PART_PS) : 0.0;
        tb_check(wait_cycles <= real'(RATE_POINT_MAX) + 0.5,
                 $sformatf("MBS-15: last operation at the port %0.1f cycles after the pause reached the unit, at most %0d",
                           wait_cycles, RATE_POINT_MAX));
      end
    end
    tb_info($sformatf("MB6 %s requested %0d cycles into a step: %0.1f partition cycles", pause ? "pause" : "throttle",
                      o, lat));
    env.pwr.request(NUM_LEVELS - 1);
  endtask

  // ===========================================================================
  // Memory and logic sessions together under cuts, commits and groups
  // ===========================================================================

  task run_random();
    int unsigned sessions;
    int unsigned launched;
    bit          stop;
    if (!$value$plusargs("SESSIONS=%d", sessions)) begin
      sessions = 30;
    end
    env.cgroup[0] = 24'h00_000f;
    env.cgroup[1] = 24'h00_0240;
    env.cgroup[2] = 24'h00_0c10;
    env.level_budget[0] = 60;
    env.sb.strict_timing = 1'b0;
    env.axi.lat_max      = 60;
    env.ras.ready_pct    = 40;
    setup_mem();
    fork
      begin
        // Cuts and raises
        for (int k = 0; k < 16; k++) begin
          repeat (tb_range(500, 4000)) @(posedge env.sys.clk_i);
          env.pwr.request(LEVEL_W'(tb_range(0, NUM_LEVELS - 1)));
        end
        env.pwr.request(NUM_LEVELS - 1);
      end
      begin
        // Commits of new base and memory base costs
        for (int round = 0; round < 3; round++) begin
          int unsigned nb[NUM_PART];
          int unsigned nm[NUM_PART];
          repeat (tb_range(3000, 9000)) @(posedge env.sys.clk_i);
          for (int p = 0; p < NUM_PART; p++) begin
            nb[p] = (round % 2 == 0) ? env.base[p] * 2 : env.base[p] / 2 + 1;
            nm[p] = (round % 2 == 0) ? env.mbase[p] + 40 : env.mbase[p] / 2 + 1;
            env.apb.wr(lhs_env::R_BASE_COST + 12'(p * 4), 32'(nb[p]));
            env.apb.wr(lhs_env::R_MEM_BASE_COST + 12'(p * 4), 32'(nm[p]));
          end
          env.tables_changing = 1'b1;
          for (int p = 0; p < NUM_PART; p++) begin
            env.base[p]  = (nb[p] < env.base[p]) ? nb[p] : env.base[p];
            env.mbase[p] = (nm[p] < env.mbase[p]) ? nm[p] : env.mbase[p];
          end
          env.commit();
          for (int p = 0; p < NUM_PART; p++) begin
            env.base[p]  = nb[p];
            env.mbase[p] = nm[p];
          end
          env.tables_changing = 1'b0;
        end
      end
    join_none
    launched = 0;
    while (launched < sessions) begin
      for (int p = 0; p < 12 && launched < sessions; p++) begin
        if (env.sb.pending[p].size() == 0 && tb_chance(30)) begin
          lhs_session s;
          if (tb_chance(50)) begin
            s = random_mem_session(p, 6, 5);
          end else begin
            s = new();
            s.max_len      = 16;
            s.max_patterns = 10;
            if (!s.randomize() with { part == p; }) begin
              tb_error("session randomization failed");
            end
          end
          env.launch(s);
          launched++;
        end
      end
      repeat (400) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
    env.wait_records(4000000);
  endtask

  // ===========================================================================
  // A cut below a memory session's divider-16 cost
  // ===========================================================================

  // The memory session costs 300 at divider 16 and level 0 gives 150, so the
  // cut pauses it (section 5.5) while a cheaper logic session keeps running.
  // It stays paused with mem_en_o high and PART_STATUS.PAUSED set, resumes
  // when the budget comes back, and its records match the model.
  task run_cut_below();
    lhs_session  m;
    lhs_session  l;
    logic [31:0] v;
    int unsigned quiet;
    longint unsigned ops;
    env.mbase[CUT_PART] = 300;
    env.base[11]        = 30;
    env.level_budget[0] = 150;
    env.sb.strict_timing = 1'b0;
    setup_mem();
    m = mem_session(CUT_PART, small_desc(4, 8, 8), 6);
    build_memories(m);
    m.mmodels[0].add_fault(lhs_mem_fault::io_fault(0, 1'b1));
    l = plain_session(11, 64, 20, 8, CAPTURE_FULL);
    env.launch(m);
    env.launch(l);
    wait_ops(CUT_PART, 2000);
    env.pwr.request(0);
    repeat (400) @(posedge env.sys.clk_i);
    ops   = env.parts[CUT_PART].steps.ops;
    quiet = 0;
    repeat (3000) begin
      @(posedge env.parts[CUT_PART].vif.clk_i);
      quiet += (env.parts[CUT_PART].mvif.mem_en_o === 1'b1);
    end
    tb_check(env.parts[CUT_PART].steps.ops == ops,
             $sformatf("section 5.5: %0d memory operations below the divider-16 cost",
                       env.parts[CUT_PART].steps.ops - ops));
    tb_check(quiet == 3000, "MBS-16: mem_en_o fell while the session was paused");
    env.apb.rd(lhs_env::R_PART_STATUS + 12'(CUT_PART * 4), v);
    tb_check(v[13] === 1'b1 && v[2:0] == ROW_RUNNING, $sformatf("PART_STATUS %08h of the paused session", v));
    check_paused_debug(m, ops - m.base_mem_ops);
    tb_check(env.parts[CUT_PART].steps.ops == ops, "section 5.5: memory operations while the debug segment was read");
    env.pwr.request(NUM_LEVELS - 1);
    env.wait_records(3000000);
    tb_check(m.seen_status == m.exp_status, "the paused memory session did not end normally");
  endtask

  // ===========================================================================
  // Quiesce timeout and late acknowledge
  // ===========================================================================

  task run_quiesce(lhs_qack_e how);
    lhs_session  s;
    logic [31:0] v;
    setup_mem();
    env.parts[15].qack_mode = how;
    env.parts[15].qack_late = 70000;
    s = mem_session(15, small_desc(3, 3), 8);
    s.want_status = STATUS_QUIESCE_TIMEOUT;
    env.launch(s);
    env.wait_records(2000000);
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[15] === 1'b1, "PAR-4: partition not held after the quiesce timeout");
    tb_check(env.parts[15].collar.ops == 0 && env.parts[15].collar.rep_writes == 0,
             "MBS-4: memory or repair writes after a quiesce timeout");
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_QUIESCE_TIMEOUT] === 1'b1, "QUIESCE_TIMEOUT not set");
    if (how == QACK_LATE) begin
      late_ack_held(15);
    end
    env.parts[15].qack_mode = QACK_NORMAL;
    env.sw_release(15);
    repeat (4000) @(posedge env.sys.clk_i);
    s = mem_session(15, small_desc(2, 3), 8);
    env.launch(s);
    env.wait_records(2000000);
  endtask

  // PAR-4: the acknowledge comes after the timeout and is ignored. The
  // partition stays HELD with the memory port shut and no record follows.
  task late_ack_held(int unsigned p);
    lhs_part_model        pm = env.parts[p];
    virtual lhs_part_if   pv = pm.vif;
    virtual lhs_tb_mem_if mv = pm.mvif;
    lhs_seq_times         seq = pm.cur;
    longint unsigned      c0 = pm.cycle;
    longint unsigned      ack_at;
    logic [31:0]          head_a;
    logic [31:0]          head_b;
    logic [31:0]          v;
    int unsigned          records = env.sb.records_checked;
    int unsigned          ops = pm.collar.ops;
    int unsigned          reps = pm.collar.rep_writes;
    int unsigned          bad = 0;
    string                what = "";

    tb_check(seq != null && seq.req_rise != 0 && seq.reset_rise != 0,
             "PAR-4: no quiesce request that timed out on the partition");
    if (seq == null) begin
      return;
    end
    while (pv.quiesce_ack !== 1'b1 && pm.cycle - c0 < 80000) begin
      @(posedge pv.clk_i);
    end
    ack_at = pm.cycle;
    tb_check(pv.quiesce_ack === 1'b1, "late acknowledge never raised, test set-up");
    tb_check(pv.quiesce_req === 1'b1, "PAR-4: quiesce request fell before the late acknowledge");
    tb_check(ack_at > seq.reset_rise && ack_at - seq.req_rise >= 65535,
             $sformatf("PAR-4: acknowledge at cycle %0d, %0d cycles after the request, timeout at cycle %0d",
                       ack_at, ack_at - seq.req_rise, seq.reset_rise));
    tb_info($sformatf("PAR-4: late acknowledge %0d cycles after the request, %0d after the timeout",
                      ack_at - seq.req_rise, ack_at - seq.reset_rise));
    env.read_ring_head(head_a);

    // HELD with the acknowledge high
    repeat (600) begin
      @(posedge pv.clk_i);
      if (pv.quiesce_req !== 1'b1 || pv.clamp !== 1'b1 || pv.part_reset !== 1'b1) begin
        bad++;
        what = $sformatf("req %b clamp %b reset %b", pv.quiesce_req, pv.clamp, pv.part_reset);
      end
      if (pv.scan_en !== 1'b0 || mv.mem_en_o !== 1'b0 || mv.mem_we_o !== 1'b0 || mv.mem_re_o !== 1'b0
          || mv.rep_we_o !== 1'b0) begin
        bad++;
        what = $sformatf("scan_en %b mem_en %b we %b re %b rep_we %b", pv.scan_en, mv.mem_en_o, mv.mem_we_o,
                         mv.mem_re_o, mv.rep_we_o);
      end
    end
    tb_check(bad == 0, $sformatf("PAR-4, MBS-4: %0d cycles not HELD after the late acknowledge, the last: %s",
                                 bad, what));
    tb_check(pm.collar.ops == ops && pm.collar.rep_writes == reps && pm.collar.ops == 0,
             $sformatf("MBS-4: %0d memory operations and %0d repair writes after the late acknowledge",
                       pm.collar.ops - ops, pm.collar.rep_writes - reps));
    tb_check(pm.sessions_seen == 1 && pm.cur == seq,
             "PAR-4: the late acknowledge started another sequence on the partition");
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[p] === 1'b1, $sformatf("PAR-4: HELD %06h after the late acknowledge", v));
    env.apb.rd(lhs_env::R_PART_STATUS + 12'(p * 4), v);
    tb_info($sformatf("PART_STATUS %08h after the late acknowledge", v));
    env.read_ring_head(head_b);
    tb_check(head_b == head_a && env.sb.records_checked == records,
             $sformatf("PAR-4: ring head moved from %0d to %0d after the late acknowledge", head_a, head_b));
  endtask

  // ===========================================================================
  // Central, engine and power-on reset in mid memory session
  // ===========================================================================

  localparam int unsigned VICTIM = 5;

  task run_reset();
    lhs_session  victim;
    lhs_session  other;
    lhs_session  idle;
    logic [31:0] v;
    bit          err;
    setup_mem();
    victim = mem_session(VICTIM, small_desc(8, 7, 7), 6);
    victim.mdesc.entry[0].spare_rows = 2;
    build_memories(victim);
    victim.mmodels[0].add_fault(lhs_mem_fault::row_fault(0, 1'b0));
    other = mem_session(9, small_desc(4, 7, 6), 8);
    env.launch(victim);
    env.launch(other);
    wait_ops(VICTIM, 3000);

    case (name)
      "mem_reset_central": begin
        victim.exp_record = 1'b0;
        other.exp_record  = 1'b0;
        env.central_reset(8);
        env.apb.read(lhs_env::R_ID, v, err);
        tb_check(!err && v === lhs_env::ID_VALUE,
                 $sformatf("REG-2: first access after a central reset read ID %h with error %0d", v, err));
        env.check_reset_values("after a central reset in a memory session");
        env.sb.pending[VICTIM].delete();
        env.sb.pending[9].delete();
        env.parts[VICTIM].cur_sess = null;
        env.parts[9].cur_sess      = null;
        env.ring_tail = 0;
        foreach (env.sb.last_tag[p]) begin
          env.sb.last_tag[p] = '0;
        end
        repeat (400) @(posedge env.sys.clk_i);
        tb_check(env.parts[0].vif.clamp === 1'b0 && env.parts[0].vif.quiesce_req === 1'b0,
                 "RST-2: an idle partition was touched by the central reset");
        tb_check(env.parts[VICTIM].mvif.mem_en_o === 1'b0,
                 "RST-2: mem_en_o still high after the central reset aborted the session");
        setup_mem();
        env.apb.rd(lhs_env::R_HELD, v);
        tb_check(v[VICTIM] === 1'b1, $sformatf("RST-2: HELD %06h, memory session's partition not held", v));
        env.sw_release(VICTIM);
        if (v[9]) begin
          env.sw_release(9);
        end
      end
      "mem_reset_engine": begin
        victim.exp_status = STATUS_ENGINE_RESET;
        env.engine_reset(VICTIM, 30);
        @(posedge env.sys.part_clk_i[VICTIM]);
        tb_check(env.parts[VICTIM].mvif.mem_en_o === 1'b0 && env.parts[VICTIM].vif.quiesce_req === 1'b1
                 && env.parts[VICTIM].vif.clamp === 1'b1,
                 "RST-3: engine reset changed the sequencer or left mem_en_o high");
        env.apb.rd(lhs_env::R_PART_STATUS + 12'(VICTIM * 4), v);
        env.wait_records(2000000);
        tb_check(env.ras.count(RAS_SESSION, VICTIM, STATUS_ENGINE_RESET) == 1,
                 "RST-3: no RAS report for the engine reset of a memory session");
        repeat (600) @(posedge env.sys.clk_i);
        env.apb.rd(lhs_env::R_HELD, v);
        tb_check(v[VICTIM] === 1'b1, "RST-3: partition not held after the engine reset");
        env.sw_release(VICTIM);
      end
      default: begin
        lhs_mem_model m = env.parts[VICTIM].collar.memory(victim.mdesc.entry[0].id);
        victim.exp_status = STATUS_ENGINE_RESET;
        env.por_reset(VICTIM, 30);
        @(posedge env.sys.part_clk_i[VICTIM]);
        tb_check(env.parts[VICTIM].vif.clamp === 1'b0 && env.parts[VICTIM].vif.quiesce_req === 1'b0
                 && env.parts[VICTIM].vif.part_reset === 1'b0 && env.parts[VICTIM].mvif.mem_en_o === 1'b0,
                 "RST-4: partition outputs not idle after the power-on reset");
        tb_check(m == null || m.repair == '0, "MBS-3: the collar kept a repair word through the power-on reset");
        env.apb.rd(lhs_env::R_PART_STATUS + 12'(VICTIM * 4), v);
        env.wait_records(2000000);
      end
    endcase
    repeat (3000) @(posedge env.sys.clk_i);

    // The partition serves a new memory session afterwards
    idle = mem_session(VICTIM, small_desc(3, 5), 4);
    env.launch(idle);
    env.wait_records(2000000);
  endtask

  // ===========================================================================
  // Abort against the end of testing
  // ===========================================================================

  // SES-15, MBS-17: an abort from a few operations before the last one to
  // after DONE gives exactly one session record, PASS with the partition
  // free or SOFTWARE_ABORT with it held, and every memory record before it
  task run_abort_race_mem();
    int unsigned aborted;
    int unsigned ahead[8] = '{80, 60, 45, 30, 20, 12, 6, 0};
    setup_mem();
    for (int i = 0; i < 8; i++) begin
      lhs_session  s = mem_session(14, small_desc(2, 4, 3), tb_range(4, 8));
      logic [31:0] v;
      s.abort_ok = 1'b1;
      env.launch(s);
      while (!s.started) begin
        @(posedge env.parts[14].vif.clk_i);
      end
      wait_session_ops(s, int'(s.mref.total_ops()) - int'(ahead[i]));
      repeat (tb_range(0, 10)) @(posedge env.sys.clk_i);
      env.sw_abort(14);
      env.wait_records(1000000);
      repeat (600) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
      tb_info($sformatf("abort %0d near the end: status %0d after %0d memory records, held %0d", i, s.seen_status,
                        s.mem_seen, v[14]));
      tb_check(v[14] == (s.seen_status == STATUS_SOFTWARE_ABORT),
               $sformatf("SES-15: record status %0d with HELD %0d", s.seen_status, v[14]));
      aborted += (s.seen_status == STATUS_SOFTWARE_ABORT);
      if (v[14]) begin
        env.sw_release(14);
        repeat (2000) @(posedge env.sys.clk_i);
      end
    end
    tb_check(aborted != 0 && aborted != 8,
             $sformatf("SES-15: %0d of 8 aborts ended their sessions, the race was not met", aborted));
  endtask

  // ===========================================================================
  // A memory template on a periodic timer
  // ===========================================================================

  // First the template alone: records and merged triggers add up to the
  // expiries. Then MBS-9: partition 21 shares a conflict group with 22,
  // which runs a long logic session, so a logic command pushed for 21 waits
  // in the queue. The first memory trigger must enter as a command of its
  // own, and only the second merges.
  task run_periodic_mem();
    lhs_session      t;
    lhs_session      blocker;
    lhs_session      waiting;
    logic [31:0]     merged;
    logic [31:0]     merged0;
    longint unsigned t0;
    int unsigned     period;
    int unsigned     p;
    int unsigned     records0;
    p      = 21;
    period = 3000;
    env.cgroup[0] = 24'h60_0000;
    setup_mem();

    t = mem_session(p, small_desc(2, 3), 6);
    env.prepare(t);
    t.reused = 1'b1;
    env.parts[p].template = t;
    env.sys.part_clk_en[p] = 1'b1;
    env.apb.wr(lhs_env::R_TEMPLATE_CMD + 12'(p * 4), {11'h0, t.target_div, 3'h0, 1'b1, 12'h0});
    env.apb.wr(lhs_env::R_TEMPLATE_ADDR + 12'(p * 4), t.desc_addr);
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period));
    t0 = env.cycle;
    while (env.cycle - t0 < longint'(4 * period) + period / 2) begin
      @(posedge env.sys.clk_i);
    end
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'h0);
    repeat (20000) @(posedge env.sys.clk_i);
    env.drain_ring();
    while (env.parts[p].template_runs.size() != 0 || env.parts[p].running) begin
      repeat (2000) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
    env.apb.rd(lhs_env::R_TRIG_MERGED, merged0);
    tb_info($sformatf("periodic memory template: %0d session records, %0d merged", env.sb.records_of[p],
                      merged0[15:0]));
    tb_check(env.sb.records_of[p] + merged0[15:0] == 4,
             $sformatf("REG-13, REG-15: %0d memory session records and %0d merged triggers for 4 expiries",
                       env.sb.records_of[p], merged0[15:0]));

    // Kinds do not merge
    records0 = env.sb.records_of[p];
    blocker  = plain_session(22, 256, 8, 16, CAPTURE_FULL);
    env.launch(blocker);
    while (!env.parts[22].running) begin
      @(posedge env.sys.clk_i);
    end
    waiting = plain_session(p, 8, 3, 8, CAPTURE_HALF);
    env.launch(waiting);
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'(period));
    t0 = env.cycle;
    while (env.cycle - t0 < longint'(2 * period) + period / 2) begin
      @(posedge env.sys.clk_i);
    end
    env.apb.wr(lhs_env::R_PERIOD + 12'(p * 4), 32'h0);
    tb_check(env.parts[22].running, "MBS-9: the blocking session ended before the triggers were counted");
    env.apb.rd(lhs_env::R_TRIG_MERGED, merged);
    tb_check(merged[15:0] - merged0[15:0] == 1,
             $sformatf("MBS-9: %0d triggers merged while a logic command waited, expected 1 (the second memory trigger)",
                       merged[15:0] - merged0[15:0]));
    env.wait_records(3000000);
    while (env.parts[p].template_runs.size() != 0 || env.parts[p].running) begin
      repeat (2000) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
    tb_check(env.sb.records_of[p] - records0 == 2,
             $sformatf("MBS-9: %0d records on partition %0d, expected the logic session and one memory session",
                       env.sb.records_of[p] - records0, p));
    env.parts[p].template = null;
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_mem_test(string name, lhs_env env);
  lhs_test_mem t;
  if (!(name inside {"mem_smoke", "mem_desc", "mem_irq_ring", "mem_ring_full", "mem_spares", "mem_faults",
                     "mem_repair_off", "mem_no_spares", "mem_prior", "mem_geometry", "mem_large",
                     "mem_repair_abort", "mem_step_cuts", "mem_random", "mem_cut_below", "mem_quiesce_timeout",
                     "mem_quiesce_late", "mem_reset_central", "mem_reset_engine", "mem_reset_por",
                     "mem_periodic", "mem_abort_race"})) begin
    return lhs_mem_cover_test(name, env);
  end
  t = new(env, name);
  return t;
endfunction

// =============================================================================
// lhs_tb_tests_counts.svh
// Flush result and periodic trigger count tests
// =============================================================================

class lhs_test_counts extends lhs_test_base;

  localparam int unsigned SETTLE_CYCLES = 30;
  localparam int unsigned RUN_CYCLES    = 60;
  localparam int unsigned SATURATED     = 16'hffff;
  localparam int unsigned QUEUE_DEPTH   = 16;

  // IRQ_STATUS.TRIGGER_DROPPED
  localparam int unsigned IRQ_TRIGGER_DROPPED = 7;

  // PERIOD writes as they execute, per partition, in central edges
  longint unsigned edges;
  longint unsigned write_edge[NUM_PART][$];
  logic [31:0]     write_value[NUM_PART][$];

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    setup();
    case (name)
      "flush_stale": run_flush_stale();
      "trig_merged": run_trig_merged();
      default:       tb_error($sformatf("no test %s in this file", name));
    endcase
  endtask

  // ===========================================================================
  // Flush result of the sessions after a failing flush
  // ===========================================================================

  // Each case breaks one chain for a flush session, then runs two sessions
  // without the flush and one with a passing flush on the same partition.
  // The last case reuses the first partition with a higher chain.
  task run_flush_stale();
    int unsigned parts[$];
    int unsigned chains[$];
    int unsigned p;

    while (parts.size() < 3) begin
      p = tb_range(0, NUM_PART - 1);
      if (!contains(parts, p)) begin
        parts.push_back(p);
      end
    end
    parts.push_back(parts[0]);
    chains.push_back(20);
    chains.push_back(200);
    chains.push_back(tb_range(21, 199));
    chains.push_back(tb_range(201, NUM_CHAINS - 1));

    foreach (parts[i]) begin
      flush_case(parts[i], chains[i]);
    end
  endtask

  task flush_case(int unsigned part, int unsigned chain);
    lhs_session s;

    // Failing flush
    s = flush_session(part);
    s.flush        = 1'b1;
    s.broken_chain = int'(chain);
    run_one(s);
    check_flush(s, 1'b1, 1'b0, chain, STATUS_FAIL,
                $sformatf("flush failing at chain %0d", chain));

    // Sessions without the flush
    for (int n = 0; n < 2; n++) begin
      s = flush_session(part);
      run_one(s);
      check_flush(s, 1'b0, 1'b0, 0, STATUS_PASS,
                  $sformatf("session %0d without the flush after a flush failing at chain %0d", n + 1, chain));
    end

    // Passing flush
    s = flush_session(part);
    s.flush = 1'b1;
    run_one(s);
    check_flush(s, 1'b1, 1'b1, 0, STATUS_PASS,
                $sformatf("passing flush after a flush failing at chain %0d", chain));
  endtask

  function lhs_session flush_session(int unsigned part);
    return plain_session(part, tb_range(4, 16), tb_range(1, 4), tb_range(DIV_MIN, DIV_MAX),
                         capture_order_e'(tb_range(0, 3)));
  endfunction

  task run_one(lhs_session s);
    env.launch(s);
    env.wait_records(1000000);
  endtask

  // Section 6.4 places the fields, section 9.7 gives their values
  task check_flush(lhs_session s, bit run, bit pass, int unsigned chain, status_e status, string what);
    lhs_record_t rec;
    int unsigned slot;
    logic [31:0] a;

    slot = (env.ring_tail + env.ring_size - 1) % env.ring_size;
    a    = env.ring_base + 32'(slot * RECORD_BYTES);
    for (int b = 0; b < RECORD_BEATS; b++) begin
      rec[b*64+:64] = env.axi.read64(a + 32'(b * 8));
    end
    tb_info($sformatf("flush_stale: partition %0d, %s: FLUSH_RUN %0d FLUSH_PASS %0d FLUSH_CHAIN %0d status %0d",
                      s.part, what, rec.flush_run, rec.flush_pass, rec.flush_chain, rec.status));
    tb_check(rec.part == s.part && s.t_record != 0,
             $sformatf("flush_stale: last record is for partition %0d, expected %0d", rec.part, s.part));
    tb_check(rec.status == status,
             $sformatf("flush_stale: partition %0d, %s: status %0d, expected %0d", s.part, what, rec.status,
                       status));
    tb_check(rec.flush_run == run && rec.flush_pass == pass && rec.flush_chain == 8'(chain),
             $sformatf({"section 9.7: partition %0d, %s: FLUSH_RUN %0d FLUSH_PASS %0d FLUSH_CHAIN %0d, ",
                        "expected %0d %0d %0d"}, s.part, what, rec.flush_run, rec.flush_pass,
                       rec.flush_chain, run, pass, chain));
  endtask

  // ===========================================================================
  // Periodic trigger counts
  // ===========================================================================

  // Admission is off, so every entry stays queued. The expiries of each
  // phase come from the PERIOD writes as they execute on the bus (REG-13).
  // Every expiry is counted once, as a new entry, a merge or a drop.
  task run_trig_merged();
    int unsigned     parts[$];
    int unsigned     spare[$];
    logic [31:0]     template_cmd;
    logic [31:0]     other_cmd;
    logic [31:0]     v;
    bit              queued[NUM_PART];
    int unsigned     timers;

    env.apb.wr(lhs_env::R_CTRL, 32'h0);
    fork
      watch_period_writes();
    join_none
    pick_commands(template_cmd, other_cmd);
    for (int q = 0; q < NUM_PART; q++) begin
      env.apb.wr(lhs_env::R_TEMPLATE_CMD + 12'(q * 4), template_cmd);
      env.apb.wr(lhs_env::R_TEMPLATE_ADDR + 12'(q * 4), env.alloc(DESC_BYTES));
    end

    // Four timers at PERIOD 1
    pick_parts(4, parts);
    clear_queued(queued);
    trig_phase("four timers at PERIOD 1", parts, 1, RUN_CYCLES, queued);
    cancel_parts(parts);

    // Three timers at PERIOD 1, one behind a queued command of its template's
    // kind and one behind a command of the other kind
    pick_parts(3, parts);
    clear_queued(queued);
    push(parts[0], template_cmd);
    push(parts[1], other_cmd);
    queued[parts[0]] = 1'b1;
    trig_phase("three timers at PERIOD 1", parts, 1, RUN_CYCLES, queued);
    cancel_parts(parts);

    // Four timers at PERIOD 2
    pick_parts(4, parts);
    clear_queued(queued);
    trig_phase("four timers at PERIOD 2", parts, 2, RUN_CYCLES, queued);
    cancel_parts(parts);

    // Full queue: every trigger is merged or dropped
    pick_parts(2, parts);
    clear_queued(queued);
    spare.delete();
    for (int q = 0; q < NUM_PART; q++) begin
      if (!contains(parts, q)) begin
        spare.push_back(q);
      end
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      push(spare[i % spare.size()], template_cmd);
    end
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'h1 << IRQ_TRIGGER_DROPPED);
    trig_phase("two timers at PERIOD 1 with the queue full", parts, 1, RUN_CYCLES, queued);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[IRQ_TRIGGER_DROPPED] === 1'b1, "REG-16: TRIGGER_DROPPED not set by a dropped trigger");
    cancel_parts(spare);

    // Saturation of TRIG_MERGED
    timers = 8;
    pick_parts(timers, parts);
    clear_queued(queued);
    env.apb.rd(lhs_env::R_TRIG_MERGED, v);
    trig_phase("eight timers at PERIOD 1 past saturation", parts, 1,
               (SATURATED - v[15:0]) / timers + 2 * RUN_CYCLES, queued);
    cancel_parts(parts);
  endtask

  // REG-1: a write executes at the edge that ends its first access cycle,
  // the one cycle of the transfer with PENABLE high and PREADY low. The bus
  // is read before the edge's updates, so the values are those of that cycle.
  task watch_period_writes();
    virtual lhs_apb_if vif = env.apb.vif;
    logic [11:0]       offset;
    forever begin
      @(posedge vif.clk_i);
      edges++;
      offset = 12'(vif.paddr) - lhs_env::R_PERIOD;
      if (vif.rst_ni === 1'b1 && vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b0
          && vif.pwrite === 1'b1 && 12'(vif.paddr) >= lhs_env::R_PERIOD && offset < 12'(NUM_PART * 4)) begin
        write_edge[offset >> 2].push_back(edges);
        write_value[offset >> 2].push_back(vif.pwdata);
      end
    end
  endtask

  // REG-13: expiries N + 1 edges after a write of N and every N after that,
  // up to the next write of the partition, whose edge has none
  function longint unsigned expiries_of(int unsigned part);
    longint unsigned total = 0;
    for (int i = 0; i + 1 < write_edge[part].size(); i++) begin
      longint unsigned period = write_value[part][i];
      if (period == 0) begin
        continue;
      end
      for (longint unsigned t = write_edge[part][i] + period + 1; t < write_edge[part][i+1]; t += period) begin
        total++;
      end
    end
    return total;
  endfunction

  // One kind, launch kind, mode and divider for every template, and a
  // command that differs only in kind or launch kind
  function void pick_commands(output logic [31:0] template_cmd, output logic [31:0] other_cmd);
    logic [4:0] div    = 5'(tb_range(DIV_MIN, DIV_MAX));
    logic [1:0] mode   = 2'(tb_range(0, NUM_MODES - 1));
    int unsigned which = tb_range(0, 2);
    bit         kind   = (which == 2);
    bit         launch = (which == 1);
    template_cmd = {11'h0, div, 2'h0, launch, kind, 2'h0, mode, 8'h0};
    other_cmd    = template_cmd;
    case (which)
      0:       other_cmd[13] = 1'b1;
      1:       other_cmd[12] = 1'b1;
      default: other_cmd[12] = 1'b0;
    endcase
    tb_info($sformatf("trig_merged: template %08h, other command %08h", template_cmd, other_cmd));
  endfunction

  function void pick_parts(int unsigned count, ref int unsigned parts[$]);
    parts.delete();
    while (parts.size() < count) begin
      int unsigned p = tb_range(0, NUM_PART - 1);
      if (!contains(parts, p)) begin
        parts.push_back(p);
      end
    end
  endfunction

  function bit contains(int unsigned parts[$], int unsigned part);
    foreach (parts[i]) begin
      if (parts[i] == part) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void clear_queued(ref bit queued[NUM_PART]);
    foreach (queued[q]) begin
      queued[q] = 1'b0;
    end
  endfunction

  task push(int unsigned part, logic [31:0] cmd);
    env.apb.wr(lhs_env::R_CMD_ADDR, env.alloc(DESC_BYTES));
    env.apb.wr(lhs_env::R_CMD_PUSH, cmd | 32'(part));
  endtask

  task cancel_parts(int unsigned parts[$]);
    logic [31:0] v;
    foreach (parts[i]) begin
      env.apb.wr(lhs_env::R_CMD_CANCEL, 32'(parts[i]));
    end
    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    tb_check(v[9] === 1'b1, $sformatf("REG-11: QUEUE_STATUS %08h after cancelling every partition", v));
  endtask

  task idle_cycles(int unsigned cycles);
    repeat (cycles) @(posedge env.sys.clk_i);
  endtask

  // The timers of parts start a few cycles apart, run for run_cycles and
  // stop a few cycles apart. A partition with queued set already holds a
  // command of the template's kind and launch kind, and its first trigger
  // merges too.
  task trig_phase(string what, int unsigned parts[$], int unsigned period, int unsigned run_cycles,
                  bit queued[NUM_PART]);
    logic [31:0]     v;
    int unsigned     count0;
    int unsigned     merged0;
    int unsigned     dropped0;
    int unsigned     count1;
    int unsigned     merged1;
    int unsigned     dropped1;
    int unsigned     added;
    int unsigned     merged;
    int unsigned     dropped;
    int unsigned     want_added;
    int unsigned     free;
    longint unsigned expiries;
    longint unsigned part_expiries;

    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    count0 = v[4:0];
    env.apb.rd(lhs_env::R_TRIG_MERGED, v);
    merged0 = v[15:0];
    env.apb.rd(lhs_env::R_TRIG_DROPPED, v);
    dropped0 = v[15:0];
    foreach (parts[i]) begin
      write_edge[parts[i]].delete();
      write_value[parts[i]].delete();
    end

    // Start, run, stop
    foreach (parts[i]) begin
      env.apb.wr(lhs_env::R_PERIOD + 12'(parts[i] * 4), 32'(period));
      idle_cycles(tb_range(0, 4));
    end
    idle_cycles(run_cycles);
    foreach (parts[i]) begin
      env.apb.wr(lhs_env::R_PERIOD + 12'(parts[i] * 4), 32'h0);
      idle_cycles(tb_range(0, 4));
    end
    idle_cycles(SETTLE_CYCLES);

    env.apb.rd(lhs_env::R_QUEUE_STATUS, v);
    count1 = v[4:0];
    env.apb.rd(lhs_env::R_TRIG_MERGED, v);
    merged1 = v[15:0];
    env.apb.rd(lhs_env::R_TRIG_DROPPED, v);
    dropped1 = v[15:0];

    // Expected outcome. With the queue not full, the first trigger of each
    // partition without a queued command adds the one entry and every later
    // trigger merges.
    expiries   = 0;
    want_added = 0;
    foreach (parts[i]) begin
      tb_check(write_edge[parts[i]].size() == 2 && write_value[parts[i]][1] == 0,
               $sformatf("trig_merged: %0d PERIOD writes of partition %0d seen on the bus, expected 2",
                         write_edge[parts[i]].size(), parts[i]));
      part_expiries = expiries_of(parts[i]);
      expiries += part_expiries;
      if (part_expiries > 0 && !queued[parts[i]]) begin
        want_added++;
      end
    end
    free       = QUEUE_DEPTH - count0;
    want_added = (want_added < free) ? want_added : free;
    added      = count1 - count0;
    merged     = merged1 - merged0;
    dropped    = dropped1 - dropped0;
    tb_info($sformatf({"trig_merged: %s: %0d expiries, %0d entries added, TRIG_MERGED %0d to %0d, ",
                       "TRIG_DROPPED %0d to %0d"}, what, expiries, added, merged0, merged1, dropped0,
                      dropped1));

    tb_check(count1 >= count0 && added == want_added,
             $sformatf("REG-15, REG-16: %s: queue went from %0d to %0d entries, expected %0d added", what,
                       count0, count1, want_added));
    if (merged0 + expiries - want_added - dropped >= SATURATED) begin
      tb_check(merged1 == SATURATED,
               $sformatf("REG-15: %s: TRIG_MERGED %0d, expected it saturated at %0d", what, merged1, SATURATED));
    end else begin
      tb_check(longint'(added) + merged + dropped == expiries,
               $sformatf("REG-13 to REG-16: %s: %0d entries added + %0d merged + %0d dropped, %0d expiries",
                         what, added, merged, dropped, expiries));
    end
    if (free >= parts.size()) begin
      tb_check(dropped == 0, $sformatf("REG-16: %s: %0d triggers dropped with %0d entries free", what,
                                       dropped, free));
    end else begin
      tb_check(dropped >= parts.size() - free,
               $sformatf("REG-16: %s: %0d triggers dropped, at least %0d expected", what, dropped,
                         parts.size() - free));
    end
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_counts_test(string name, lhs_env env);
  lhs_test_counts t;
  if (!(name inside {"flush_stale", "trig_merged"})) begin
    return null;
  end
  t = new(env, name);
  return t;
endfunction

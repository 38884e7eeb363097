// =============================================================================
// lhs_tb_tests_mem_repair.svh
// Repair write races with aborts and engine resets
// =============================================================================

// One event at a memory port, sampled just after the edge that starts its cycle
typedef struct {
  longint unsigned cycle;
  bit              repair;
  int unsigned     id;
  lhs_repair_t     word;
} lhs_port_event_t;

class lhs_test_mem_repair extends lhs_test_mem;

  localparam int unsigned RACE_PART      = 11;
  localparam int unsigned QUEUE_PART     = 17;
  localparam int unsigned FILL_PART      = 3;
  localparam int unsigned AFTER_WRITE    = 30;
  localparam int unsigned RESET_CYCLES   = 12;
  localparam time         SAMPLE_PS      = 20;
  localparam logic [11:0] R_UNVERIFIED   = 12'h130;
  localparam int unsigned IRQ_UNVERIFIED = 9;


  // Memories of a race session: one to settle the divider, one to repair
  localparam int unsigned SETTLE_ID = 3;
  localparam int unsigned REPAIR_ID = 12;

  // ===========================================================================
  // Port watch
  // ===========================================================================

  virtual lhs_tb_mem_if watched;
  int unsigned          watched_part;
  time                  period;
  longint unsigned      cyc;
  time                  edge_now;
  longint unsigned      last_en;
  lhs_port_event_t      events[$];

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  task automatic watch_port();
    forever begin
      @(posedge watched.clk_i);
      cyc++;
      edge_now = $time;
      #(SAMPLE_PS);
      if (watched.mem_en_o === 1'b1) begin
        last_en = cyc;
        if (watched.mem_we_o === 1'b1 || watched.mem_re_o === 1'b1) begin
          events.push_back('{cyc, 1'b0, watched.mem_id_o, '0});
        end
      end
      if (watched.rep_we_o === 1'b1) begin
        events.push_back('{cyc, 1'b1, watched.rep_id_o, lhs_repair_t'(watched.rep_data_o)});
      end
    end
  endtask

  task start_watch(int unsigned p);
    time t0;
    watched      = env.parts[p].mvif;
    watched_part = p;
    env.sys.part_clk_en[p] = 1'b1;
    @(posedge watched.clk_i);
    t0 = $time;
    @(posedge watched.clk_i);
    period = $time - t0;
    fork
      watch_port();
    join_none
  endtask

  // Just after the watch has sampled the next cycle
  task next_sample();
    @(posedge watched.clk_i);
    #(SAMPLE_PS + 1);
  endtask

  function time edge_of(longint unsigned c);
    return (c >= cyc) ? edge_now + time'(c - cyc) * period : edge_now - time'(cyc - c) * period;
  endfunction

  // Cycle of the n-th operation on memory id from event mark on, 0 if none
  // came within max_cycles
  task automatic wait_op(int unsigned id, int unsigned n, int unsigned mark, output longint unsigned at,
                         input longint unsigned max_cycles = 200000);
    int unsigned     seen = 0;
    int unsigned     k = mark;
    longint unsigned start = cyc;
    at = 0;
    forever begin
      while (k < events.size()) begin
        if (!events[k].repair && events[k].id == id) begin
          seen++;
          if (seen == n) begin
            at = events[k].cycle;
            return;
          end
        end
        k++;
      end
      if (cyc - start > max_cycles) begin
        tb_error($sformatf("operation %0d on memory %0d never came, test set-up", n, id));
        return;
      end
      next_sample();
    end
  endtask

  // Cycle of the first repair write to memory id of a word other than
  // skip from event mark on, 0 if none came within max_cycles
  task automatic wait_write(int unsigned id, lhs_repair_t skip, int unsigned mark, output longint unsigned at,
                            input longint unsigned max_cycles = 200000);
    longint unsigned start = cyc;
    at = 0;
    forever begin
      find_write(id, skip, mark, at);
      if (at != 0) begin
        return;
      end
      if (cyc - start > max_cycles) begin
        tb_error($sformatf("no new repair word for memory %0d came, test set-up", id));
        return;
      end
      next_sample();
    end
  endtask

  function void find_write(int unsigned id, lhs_repair_t skip, int unsigned mark, output longint unsigned at);
    at = 0;
    for (int k = mark; k < events.size(); k++) begin
      if (events[k].repair && events[k].id == id && events[k].word != skip) begin
        at = events[k].cycle;
        return;
      end
    end
  endfunction

  function int unsigned writes_to(int unsigned id, int unsigned mark);
    int unsigned n = 0;
    for (int k = mark; k < events.size(); k++) begin
      if (events[k].repair && events[k].id == id) begin
        n++;
      end
    end
    return n;
  endfunction

  function longint unsigned find_op(int unsigned id, int unsigned n, int unsigned mark);
    int unsigned seen = 0;
    for (int k = mark; k < events.size(); k++) begin
      if (!events[k].repair && events[k].id == id) begin
        seen++;
        if (seen == n) begin
          return events[k].cycle;
        end
      end
    end
    return 0;
  endfunction

  // Reset phases within a cycle, in hundredths of the period
  static function int unsigned phase_of(int unsigned k);
    case (k % 3)
      0:       return 30;
      1:       return 62;
      default: return 96;
    endcase
  endfunction

  // Engine reset asserted at a phase of cycle c, or at once when that is past
  task automatic reset_at(longint unsigned c, int unsigned phase, output longint unsigned at);
    time t;
    while (cyc < c) begin
      next_sample();
    end
    t = edge_of(c) + period * phase / 100;
    if ($time < t) begin
      #(t - $time);
    end
    at = cyc;
    env.sys.part_rst_n[watched_part] = 1'b0;
  endtask

  task release_reset();
    repeat (RESET_CYCLES) @(posedge watched.clk_i);
    env.sys.part_rst_n[watched_part] <= 1'b1;
  endtask

  // Cycles until mem_en_o has been low for a while, then the last cycle in
  // which it was high
  task automatic wait_stop(output longint unsigned stop);
    int unsigned low = 0;
    int unsigned n = 0;
    while (low < 8 && n < 20000) begin
      next_sample();
      low = (watched.mem_en_o === 1'b1) ? 0 : low + 1;
      n++;
    end
    stop = last_en;
  endtask

  // ===========================================================================
  // Software
  // ===========================================================================

  task read_unverified(int unsigned p, output bit flag, output bit irq);
    logic [31:0] v;
    env.apb.rd(R_UNVERIFIED, v);
    flag = v[p];
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    irq = v[IRQ_UNVERIFIED];
  endtask

  task clear_unverified(int unsigned p);
    env.apb.wr(R_UNVERIFIED, 32'(1 << p));
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'(1 << IRQ_UNVERIFIED));
  endtask

  // The engine's flag reaches UNVERIFIED with its next ISO_STATUS, which
  // the abort's move to HELD sends (PAR-25)
  task check_unverified(int unsigned p, bit want, string what);
    bit flag;
    bit irq;
    read_unverified(p, flag, irq);
    tb_check(flag === want && irq === want,
             $sformatf("%s: UNVERIFIED bit %0d reads %0b and IRQ_STATUS.UNVERIFIED_REPAIR %0b, expected %0b", what, p,
                       flag, irq, want));
  endtask

  task held_release(int unsigned p, string what);
    logic [31:0] v;
    repeat (300) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[p] === 1'b1, $sformatf("%s: partition %0d not held after the session ended", what, p));
  endtask

  task release_part(int unsigned p);
    int unsigned n = 0;
    env.sw_release(p);
    while ((env.parts[p].vif.quiesce_req !== 1'b0 || env.parts[p].vif.clamp !== 1'b0) && n < 4000) begin
      @(posedge env.sys.clk_i);
      n++;
    end
    tb_check(n < 4000, $sformatf("partition %0d not released after RELEASE", p));
    repeat (100) @(posedge env.sys.clk_i);
    clear_unverified(p);
  endtask

  // The session record that the scoreboard checked last for the partition
  function lhs_mem_sess_record_t record_of(int unsigned p);
    return env.sb.last_mem_sess[p];
  endfunction

  // ===========================================================================
  // Top
  // ===========================================================================

  virtual task run();
    case (name)
      "mem_repair_race":   run_race();
      "mem_repair_queued": run_queued();
      default:             tb_error($sformatf("no repair test %s", name));
    endcase
  endtask

  // ===========================================================================
  // MB5: an engine reset or a software abort at every cycle of a repair
  // ===========================================================================

  // Memory 0 takes the raises to divider 4, so the repair of memory 1 runs
  // at the target divider. Its size sets the time from START to the repair,
  // and with it the phase of the partition clock against the central one
  // there. Memory 1 has PRIOR with spare IO 0 in use and a failing row,
  // which a spare row repairs, so its new word adds one row entry to PRIOR.
  function lhs_session race_session(int unsigned div, int unsigned longer = 0);
    lhs_mem_desc d = new();
    lhs_repair_t prior = '0;
    lhs_session  s;
    prior.io[0].valid     = 1'b1;
    prior.io[0].bit_index = 5;
    d.set_count(2);
    d.entry[0].set(SETTLE_ID, ((div == DIV_MIN) ? 6 : 3) + longer, 8, 0, 0, 0, 1);
    d.entry[1].set(REPAIR_ID, 4, 16, 1, 2, 1, 3, prior);
    s = mem_session(RACE_PART, d, div);
    build_memories(s);
    s.mmodels[1].add_fault(lhs_mem_fault::row_fault(5, 1'b1));
    return s;
  endfunction

  // Calibration of one whole session
  int unsigned          first_ops;
  int unsigned          gap;
  longint unsigned      cal_op[$];
  lhs_repair_t          race_prior;
  lhs_repair_t          race_word;

  // Stops reached, in cycles from the last operation of the first pass and
  // from the write of the new word, and how often that write was made
  int unsigned          from_pass[int];
  int unsigned          from_write[int];
  int unsigned          taken;
  int unsigned          dropped;

  task run_race();
    string           how;
    int unsigned     div;
    lhs_session      s;
    int unsigned     mark;
    longint unsigned last_first;
    longint unsigned write;
    string           missing;
    string           reached;

    if (!$value$plusargs("RACE=%s", how)) begin
      how = "reset";
    end
    if (!$value$plusargs("DIV=%d", div)) begin
      div = 4;
    end
    env.watchdog_cycles = 8000000;
    env.ring_size       = 1024;
    setup_mem();
    env.reg_poll_enable = 1'b0;
    env.sw_poll_gap     = 50;
    start_watch(RACE_PART);

    // Whole session: the gap from the last operation of the first pass to
    // the new word's write
    s = race_session(div);
    env.prepare(s);
    expect_outcome(s, 1, MEM_REPAIRED, "MB5");
    race_prior = s.mdesc.entry[1].prior;
    race_word  = s.mref.result[1].messages[0].word;
    first_ops  = s.mref.result[1].first_pass_ops;
    mark       = events.size();
    env.launch_prepared(s);
    wait_write(REPAIR_ID, race_prior, mark, write);
    last_first = find_op(REPAIR_ID, first_ops, mark);
    env.wait_records(2000000);
    if (write == 0 || last_first == 0 || write <= last_first) begin
      tb_error($sformatf("MB5: no new repair write after the first pass at divider %0d, test set-up", div));
      return;
    end
    gap = write - last_first;
    for (int n = 1; n <= int'(first_ops); n++) begin
      cal_op.push_back(find_op(REPAIR_ID, n, mark));
    end
    tb_info($sformatf("MB5 divider %0d: new word %012h written %0d cycles after the first pass of %0d operations",
                      div, race_word, gap, first_ops));
    clear_unverified(RACE_PART);

    // Resets are placed exactly: from the last operation of the first pass
    // up to two cycles past the calibrated write, then from the write seen.
    // Aborts must reach every cycle from that operation on.
    missing = "";
    if (how == "abort") begin
      race_aborts(div);
      for (int o = 0; o <= int'(gap + AFTER_WRITE); o++) begin
        if (!from_pass.exists(o)) begin
          missing = {missing, $sformatf(" %0d", o)};
        end
      end
    end else begin
      for (int o = 0; o <= int'(gap) + 1; o++) begin
        race_reset(div, o, 1'b0);
      end
      for (int r = 0; r <= int'(AFTER_WRITE); r++) begin
        race_reset(div, r, 1'b1);
      end
    end
    reached = "";
    foreach (from_write[r]) begin
      reached = {reached, $sformatf(" %0d", r)};
    end
    tb_info($sformatf("MB5 %s at divider %0d: new word written %0d times and not %0d times, stops at these cycles from the write:%s",
                      how, div, taken, dropped, reached));
    tb_check(missing.len() == 0, $sformatf("MB5 %s at divider %0d: cycles after the first pass never reached:%s", how,
                                           div, missing));
    tb_check(taken != 0 && dropped != 0, $sformatf("MB5 %s: the new word was written %0d times and not %0d times",
                                                   how, taken, dropped));

    // The partition serves a whole session afterwards
    s = race_session(div);
    env.launch(s);
    env.wait_records(2000000);
  endtask

  // Whether the new word reached the port, and where the stop fell
  function void race_outcome(int unsigned mark, longint unsigned stop, longint unsigned last_first,
                             output bit loaded);
    longint unsigned write;
    find_write(REPAIR_ID, race_prior, mark, write);
    loaded = write != 0;
    if (loaded) begin
      taken++;
      from_write[int'(stop)-int'(write)]++;
    end else begin
      dropped++;
    end
    from_pass[int'(stop)-int'(last_first)]++;
  endfunction

  // Record and words after the session's end. A word loaded is reported,
  // and a session stopped before the analysis could have sent REPAIR
  // reports none.
  task automatic race_record(lhs_session s, bit loaded, bit early, string what);
    lhs_mem_sess_record_t sr;
    int unsigned          checked = env.sb.repair_words_checked;
    env.wait_records(2000000);
    sr = record_of(RACE_PART);
    tb_check(env.sb.repair_words_checked > checked, $sformatf("%s: the repair words were not checked", what));
    if (loaded) begin
      tb_check(sr.unverified_valid && sr.unverified_index == 1 && sr.unverified == race_word,
               $sformatf("%s: new word %012h loaded, the record reports %0d/%0d/%012h", what, race_word,
                         sr.unverified_valid, sr.unverified_index, sr.unverified));
    end
    if (early) begin
      tb_check(!sr.unverified_valid, $sformatf("%s: stopped before the first pass was compared, the record reports %0d/%0d/%012h",
                                               what, sr.unverified_valid, sr.unverified_index, sr.unverified));
    end
  endtask

  // Engine reset o cycles after the last operation of the first pass, or
  // after the new word's write when after_write is set
  task automatic race_reset(int unsigned div, int unsigned o, bit after_write);
    lhs_session      s = race_session(div);
    lhs_mem_collar   collar = env.parts[RACE_PART].collar;
    int unsigned     mark;
    int unsigned     errors;
    int unsigned     phase = phase_of(o);
    longint unsigned last_first;
    longint unsigned write;
    longint unsigned target;
    longint unsigned at;
    bit              loaded;
    string           what;

    s.want_status = STATUS_ENGINE_RESET;
    mark          = events.size();
    env.launch(s);
    errors = collar.errors;
    if (!after_write) begin
      wait_op(REPAIR_ID, first_ops, mark, last_first);
      target = last_first + o;
    end else begin
      wait_write(REPAIR_ID, race_prior, mark, write);
      target = write + o;
    end
    reset_at(target, phase, at);
    what = $sformatf("MB5 engine reset %0d cycles after %s, phase %0d%%", o,
                     after_write ? "the write" : "the first pass", phase);
    tb_check(at == target, $sformatf("%s: placed %0d cycles late", what, at - target));
    release_reset();
    next_sample();
    next_sample();
    tb_check(watched.mem_en_o === 1'b0 && watched.rep_we_o === 1'b0,
             "MBS-4: memory or repair output in the first cycles after an engine reset");

    last_first = find_op(REPAIR_ID, first_ops, mark);
    race_outcome(mark, at, last_first, loaded);
    tb_check(collar.errors == errors, $sformatf("%s: the collar reported %0d errors, the last: %s", what,
                                                collar.errors - errors, collar.last_error));
    race_record(s, loaded, at <= last_first, what);
    held_release(RACE_PART, what);
    check_unverified(RACE_PART, 1'b0, what);
    release_part(RACE_PART);
  endtask

  // Software aborts aimed at each cycle from the last operation of the
  // first pass. The abort takes effect a fixed number of central cycles
  // after the setup edge of its APB write and reaches the engine through a
  // synchronizer, so the lead from the setup edge to the start of the stop
  // cycle lies within about one partition period. The measured leads give
  // that window, and each session aims at the first wanted cycle that one
  // of the upcoming central edges reaches within it. A cycle aimed at and
  // not reached is tried again later, at most eight times.
  //
  // The write of the new word and the stop of an abort both follow a
  // central edge, and a central cycle is close to two partition cycles, so
  // an abort shortly after the write stops an even number of cycles after
  // it. The cycles are therefore counted from the end of the first pass,
  // which follows the partition clock. Partition 11 has the slowest clock,
  // whose phase moves fastest against the central one, and the random wait
  // before each launch moves the central grid against the first pass.
  time         lead_lo;
  time         lead_hi;
  int unsigned lead_count;
  time         central_edge;
  time         central_period;
  int unsigned abort_wanted[$];
  int unsigned abort_tries[int unsigned];
  int unsigned grid_misses;

  task automatic watch_central();
    forever begin
      @(posedge env.sys.clk_i);
      central_edge = $time;
    end
  endtask

  task automatic race_aborts(int unsigned div);
    int unsigned anchor;
    int unsigned sessions = 0;
    int unsigned limit;
    time         t0;

    @(posedge env.sys.clk_i);
    t0 = $time;
    @(posedge env.sys.clk_i);
    central_period = $time - t0;
    fork
      watch_central();
    join_none

    // Anchor operation far enough ahead of the first pass's end
    anchor = first_ops;
    while (anchor > 1 && cal_op[first_ops-1] - cal_op[anchor-1] < 60) begin
      anchor--;
    end
    for (int unsigned o = 0; o <= gap + AFTER_WRITE; o++) begin
      abort_wanted.push_back(o);
      abort_tries[o] = 0;
    end

    // Sessions whose grid meets no wanted cycle still abort, so the count
    // of sessions is bounded as well
    limit = 8 * abort_wanted.size();
    while (abort_wanted.size() != 0 && sessions < limit) begin
      race_abort(div, anchor, sessions % 3);
      sessions++;
    end
    tb_info($sformatf("MB5 abort at divider %0d: lead %0d to %0d ps from %0d aborts, %0d sessions, %0d without a wanted cycle on their grid",
                      div, lead_lo, lead_hi, lead_count, sessions, grid_misses));
  endtask

  // Lead window to aim with. Before any abort is seen a guess stands in.
  // The measured leads spread a little more than one partition period, so
  // past one period only the leads shared by every one-period window inside
  // the measured range are aimed at.
  function void lead_window(output longint mid, output longint margin);
    longint spread = longint'(lead_hi - lead_lo);
    longint cycle  = longint'(period);
    if (lead_count == 0) begin
      mid    = 20 * cycle;
      margin = cycle / 2;
      return;
    end
    mid = (longint'(lead_lo) + longint'(lead_hi)) / 2;
    if (spread > cycle) begin
      margin = cycle - spread / 2;
    end else begin
      margin = (spread / 2 > cycle / 4) ? spread / 2 : cycle / 4;
    end
  endfunction

  // Setup edge nearest to the one that stops in cycle c, and whether its
  // lead falls inside the window. An edge on the window's border is
  // refused, since there the partition and central edges coincide.
  function bit setup_for(longint unsigned c, longint mid, longint margin, output time setup);
    longint step     = longint'(central_period);
    longint want     = longint'(edge_of(c)) - mid;
    longint earliest = longint'($time) + step / 4;
    longint from     = (want > earliest) ? want : earliest;
    longint at;
    at = longint'(central_edge) + (from - longint'(central_edge) + step / 2) / step * step;
    while (at < earliest) begin
      at += step;
    end
    setup = time'(at);
    return at - want < margin && want - at < margin;
  endfunction

  task automatic race_abort(int unsigned div, int unsigned anchor, int unsigned longer);
    lhs_session      s = race_session(div, longer);
    lhs_mem_collar   collar = env.parts[RACE_PART].collar;
    int unsigned     mark;
    int unsigned     errors;
    int unsigned     o;
    int              pick;
    longint unsigned at_anchor;
    longint unsigned last_first;
    longint unsigned base;
    longint unsigned stop;
    longint          mid;
    longint          margin;
    time             setup;
    time             lead;
    bit              aimed;
    bit              loaded;
    string           what;
    int unsigned     left[$];

    repeat (tb_range(0, 300)) @(posedge env.sys.clk_i);
    s.want_status = STATUS_SOFTWARE_ABORT;
    mark          = events.size();
    env.launch(s);
    errors = collar.errors;
    wait_op(REPAIR_ID, anchor, mark, at_anchor);
    base = at_anchor + (cal_op[first_ops-1] - cal_op[anchor-1]);

    // First wanted cycle that an upcoming central edge reaches
    lead_window(mid, margin);
    pick = -1;
    if (lead_count != 0) begin
      foreach (abort_wanted[i]) begin
        if (setup_for(base + abort_wanted[i], mid, margin, setup)) begin
          pick = i;
          break;
        end
      end
    end
    aimed = pick >= 0;
    if (aimed) begin
      o = abort_wanted[pick];
      abort_wanted.delete(pick);
    end else begin
      o = abort_wanted[0];
      void'(setup_for(base + o, mid, margin, setup));
      grid_misses++;
    end
    if ($time < setup - central_period / 4) begin
      #(setup - central_period / 4 - $time);
    end
    env.sw_abort(RACE_PART);
    wait_stop(stop);
    lead = edge_of(stop) - setup;
    if (lead_count == 0 || lead < lead_lo) begin
      lead_lo = lead;
    end
    if (lead_count == 0 || lead > lead_hi) begin
      lead_hi = lead;
    end
    lead_count++;

    // The last operation of the first pass is known from the anchor when
    // the abort came first
    last_first = find_op(REPAIR_ID, first_ops, mark);
    if (last_first == 0) begin
      last_first = base;
    end
    race_outcome(mark, stop, last_first, loaded);

    // Cycles still wanted
    if (aimed) begin
      abort_tries[o]++;
      if (abort_tries[o] < 8) begin
        abort_wanted.push_back(o);
      end
    end
    foreach (abort_wanted[i]) begin
      if (!from_pass.exists(int'(abort_wanted[i]))) begin
        left.push_back(abort_wanted[i]);
      end
    end
    abort_wanted = left;

    what = $sformatf("MB5 software abort %s %0d cycles after the first pass, stopped %0d cycles after it, lead %0d ps",
                     aimed ? "aimed" : "off the grid of", o, int'(stop) - int'(last_first), lead);
    tb_info(what);
    tb_check(collar.errors == errors, $sformatf("%s: the collar reported %0d errors, the last: %s", what,
                                                collar.errors - errors, collar.last_error));
    race_record(s, loaded, stop <= last_first, what);
    held_release(RACE_PART, what);
    check_unverified(RACE_PART, loaded, what);
    release_part(RACE_PART);
  endtask

  // ===========================================================================
  // MB7: a reset in a later memory's verify pass with results queued
  // ===========================================================================

  // Four memories, each with a failing row that a spare row repairs. The
  // ring is full before the session starts, so the first result waits in
  // the row and the later ones in the engine.
  function lhs_session queued_session();
    lhs_mem_desc d = new();
    lhs_session  s;
    int unsigned ids[4] = '{2, 9, 14, 6};
    d.set_count(4);
    foreach (ids[i]) begin
      d.entry[i].set(ids[i], 4, 8, 0, 2, 0, 1 + i % 3);
    end
    s = mem_session(QUEUE_PART, d, 4);
    build_memories(s);
    foreach (ids[i]) begin
      s.mmodels[i].add_fault(lhs_mem_fault::row_fault(3 + 2 * i, i % 2));
    end
    return s;
  endfunction

  // A logic session of another partition fills the ring of two slots
  task fill_ring();
    lhs_session  s = plain_session(FILL_PART, 4, 2, 4, CAPTURE_FULL);
    logic [31:0] head;
    int unsigned n = 0;
    env.launch(s);
    do begin
      repeat (200) @(posedge env.sys.clk_i);
      env.read_ring_head(head);
      n++;
    end while ((int'(head) + env.ring_size - env.ring_tail) % env.ring_size == 0 && n < 500);
    tb_check(n < 500, "MB7: the ring was not filled, test set-up");
  endtask

  // Case 0 to 2: engine reset 2 operations into memory 2's verify pass,
  // in the middle of it, and in the cycle of its new word's write. Case 3:
  // engine reset in memory 2's first pass. Case 4: software abort in the
  // middle of memory 2's verify pass.
  task run_queued();
    env.ring_size       = 2;
    env.watchdog_cycles = 3000000;
    setup_mem();
    env.reg_poll_enable = 1'b0;
    start_watch(QUEUE_PART);
    clear_unverified(QUEUE_PART);
    for (int c = 0; c < 5; c++) begin
      queued_case(c);
    end
  endtask

  task automatic queued_case(int unsigned c);
    lhs_session           s = queued_session();
    lhs_mem_collar        collar = env.parts[QUEUE_PART].collar;
    lhs_mem_sess_record_t sr;
    lhs_repair_t          word[3];
    lhs_repair_t          prior[3];
    int unsigned          ids[3];
    int unsigned          last_id;
    int unsigned          mark;
    int unsigned          errors;
    int unsigned          checked;
    int unsigned          pass_ops;
    longint unsigned      write;
    longint unsigned      op;
    longint unsigned      at;
    bit                   software = c == 4;
    string                what;

    s.want_status = software ? STATUS_SOFTWARE_ABORT : STATUS_ENGINE_RESET;
    env.prepare(s);
    for (int i = 0; i < 3; i++) begin
      expect_outcome(s, i, MEM_REPAIRED, "MB7");
      word[i]  = s.mref.result[i].messages[0].word;
      prior[i] = s.mdesc.entry[i].prior;
      ids[i]   = s.mdesc.entry[i].id;
    end
    last_id  = s.mdesc.entry[3].id;
    pass_ops = s.mref.result[2].first_pass_ops;
    what     = $sformatf("MB7 case %0d", c);

    env.sw_hold = 1'b1;
    fill_ring();
    mark = events.size();
    env.launch_prepared(s);
    errors = collar.errors;
    case (c)
      0, 1: begin
        wait_write(ids[2], prior[2], mark, write);
        wait_op(ids[2], pass_ops + ((c == 0) ? 2 : pass_ops / 2), mark, op);
        reset_at(op, phase_of(c), at);
      end
      2: begin
        wait_write(ids[2], prior[2], mark, write);
        reset_at(write, phase_of(1), at);
      end
      3: begin
        wait_op(ids[2], pass_ops / 2, mark, op);
        reset_at(op, phase_of(2), at);
      end
      default: begin
        wait_write(ids[2], prior[2], mark, write);
        wait_op(ids[2], pass_ops + pass_ops / 2, mark, op);
        env.sw_abort(QUEUE_PART);
      end
    endcase
    if (!software) begin
      release_reset();
    end
    repeat (3000) @(posedge env.sys.clk_i);
    tb_check(collar.errors == errors, $sformatf("%s: the collar reported %0d errors, the last: %s", what,
                                                collar.errors - errors, collar.last_error));

    // Memory 0 and 1 hold their verified words, memory 2 its new word if the
    // port wrote it, else PRIOR, and memory 3 is never reached
    find_write(ids[2], prior[2], mark, write);
    tb_check(writes_to(last_id, mark) == 0, $sformatf("%s: memory 3 was loaded", what));
    tb_check(collar.memory(ids[0]).repair == word[0] && collar.memory(ids[1]).repair == word[1],
             $sformatf("%s: memories 0 and 1 hold %012h and %012h, their REPAIRED words are %012h and %012h", what,
                       collar.memory(ids[0]).repair, collar.memory(ids[1]).repair, word[0], word[1]));
    tb_check(collar.memory(ids[2]).repair == ((write != 0) ? word[2] : prior[2]),
             $sformatf("%s: memory 2 holds %012h, %0s", what, collar.memory(ids[2]).repair,
                       (write != 0) ? "its new word was written" : "no new word was written"));
    tb_check(c == 3 || c == 2 || write != 0, $sformatf("%s: the new word of memory 2 was never written", what));

    checked     = env.sb.repair_words_checked;
    env.sw_hold = 1'b0;
    env.wait_records(3000000);
    sr = record_of(QUEUE_PART);
    tb_check(env.sb.repair_words_checked > checked, $sformatf("%s: the repair words were not checked", what));

    // With the link down the result queued in the engine is lost, and the
    // one held in the row is written. A software abort sends every queued
    // result after ABORTED.
    tb_check(s.mem_seen == (software ? 2 : 1),
             $sformatf("%s: %0d memory records written, expected %0d", what, s.mem_seen, software ? 2 : 1));
    if (c == 3) begin
      tb_check(sr.unverified_valid && sr.unverified_index == 1 && sr.unverified == word[1],
               $sformatf("%s: the record reports %0d/%0d/%012h, the latest REPAIR was %012h of memory 1", what,
                         sr.unverified_valid, sr.unverified_index, sr.unverified, word[1]));
    end else if (write != 0) begin
      tb_check(sr.unverified_valid && sr.unverified_index == 2 && sr.unverified == word[2],
               $sformatf("%s: the record reports %0d/%0d/%012h, memory 2 holds %012h unverified", what,
                         sr.unverified_valid, sr.unverified_index, sr.unverified, word[2]));
    end
    held_release(QUEUE_PART, what);
    check_unverified(QUEUE_PART, software, what);
    release_part(QUEUE_PART);
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_mem_repair_test(string name, lhs_env env);
  lhs_test_mem_repair t;
  if (!(name inside {"mem_repair_race", "mem_repair_queued"})) begin
    return null;
  end
  t = new(env, name);
  return t;
endfunction

// =============================================================================
// lhs_tb_tests_mem_cover.svh
// Memory BIST cover points at the top level
// =============================================================================

// =============================================================================
// Rate changes within an address step
// =============================================================================

// Where a memory session stood when a pause or a throttle reached its engine
typedef enum int {
  MEM_STEP_START,
  MEM_STEP_ISSUE,
  MEM_STEP_READS,
  MEM_STEP_COMPARE,
  MEM_STEP_IDLE,
  MEM_STEP_BOUNDARY,
  MEM_STEP_ELEMENT,
  MEM_STEP_BACKGROUND,
  MEM_STEP_BETWEEN
} lhs_mem_step_e;

localparam int unsigned MEM_STEP_PHASES = 9;

// Debug phases of the memory BIST that run a pass
localparam logic [2:0] MEM_DBG_FIRST_PASS = 3'd2;
localparam logic [2:0] MEM_DBG_VERIFY     = 3'd4;

// Rate changes seen per phase, index 1 for a pause, shared between the
// monitor of the testbench module and the tests
class lhs_mem_step_hits;
  static int unsigned count[2][MEM_STEP_PHASES];
  static int unsigned sessions;

  // The few cycles between the start grant and the first operation carry
  // no bin, because a cut cannot be timed into them from the budget port
  static function bit all_hit();
    foreach (count[k, ph]) begin
      if (count[k][ph] == 0 && ph != MEM_STEP_START) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  static function string missing();
    string         text = "";
    lhs_mem_step_e phase;
    foreach (count[k, ph]) begin
      if (count[k][ph] == 0 && ph != MEM_STEP_START) begin
        phase = lhs_mem_step_e'(ph);
        text  = {text, " ", (k != 0) ? "pause:" : "throttle:", phase.name()};
      end
    end
    return text;
  endfunction
endclass

// Follows the operations of one partition's memory BIST through the steps
// of the descriptor. Fed once per partition cycle with the ports of the
// memory BIST unit.
class lhs_mem_step_monitor;
  lhs_mem_desc     desc;
  bit              armed;
  longint unsigned cycle;
  longint unsigned session_ops;
  longint unsigned pass_ops;
  logic [2:0]      phase_q;
  logic [3:0]      index_q;
  longint unsigned last_read;
  bit              read_seen;
  bit              wait_q;
  lhs_mem_unit_log log;

  function void start(lhs_mem_desc d);
    desc        = d;
    armed       = 1'b1;
    log         = lhs_mem_unit_log::find(d, 1'b1);
    session_ops = 0;
    pass_ops    = 0;
    read_seen   = 1'b0;
    phase_q     = '0;
    index_q     = '0;
  endfunction

  // Called at every edge whose cycle has stop_i or done_o high, or no
  // memory session
  function void stop();
    if (armed && log != null && !log.stopped) begin
      log.stopped = 1'b1;
      log.stop_t  = $time;
    end
    armed = 1'b0;
    desc  = null;
    log   = null;
  endfunction

  // Where operation number ops of the current pass lies
  function lhs_mem_step_e position(int unsigned index, longint unsigned ops);
    longint unsigned words = desc.entry[index].words();
    longint unsigned per_background = words * desc.ops_per_address();
    longint unsigned background = ops / per_background;
    longint unsigned rest = ops % per_background;
    int unsigned     element = 0;
    int unsigned     count;
    longint unsigned address;

    for (int e = 0; e < int'(desc.elements); e++) begin
      element = e;
      if (rest < words * desc.elem[e].count) begin
        break;
      end
      rest -= words * desc.elem[e].count;
    end
    count   = desc.elem[element].count;
    address = rest / count;
    if (rest % count != count - 1) begin
      return MEM_STEP_ISSUE;
    end
    if (address != words - 1) begin
      return MEM_STEP_BOUNDARY;
    end
    if (element != desc.elements - 1 || background + 1 >= desc.background_count()) begin
      return MEM_STEP_ELEMENT;
    end
    return MEM_STEP_BACKGROUND;
  endfunction

  // One cycle. Returns 1 with the phase when a pause or throttle arrived.
  function bit sample(bit rate_wait, rate_t rate_req, rate_t rate_now, bit apply, bit op, bit read,
                      logic [2:0] phase, logic [3:0] index, output lhs_mem_step_e where,
                      output bit pause);
    bit arrived;
    bit in_pass;

    cycle++;
    arrived = 1'b0;
    where   = MEM_STEP_START;
    pause   = rate_req.pause;
    if (phase != phase_q || index != index_q) begin
      pass_ops = 0;
    end
    in_pass = phase inside {MEM_DBG_FIRST_PASS, MEM_DBG_VERIFY};

    // Classify before this cycle's operation is counted
    if (armed && desc != null && rate_wait && !wait_q && !rate_now.pause &&
        (rate_req.pause || rate_req.div > rate_now.div)) begin
      arrived = 1'b1;
      if (session_ops == 0 && !op) begin
        where = MEM_STEP_START;
      end else if (!in_pass || (pass_ops == 0 && !op)) begin
        where = MEM_STEP_BETWEEN;
      end else if (op) begin
        where = position(index, pass_ops);
      end else if (read_seen && cycle - last_read <= desc.entry[index].latency) begin
        where = MEM_STEP_READS;
      end else if (!apply) begin
        where = MEM_STEP_COMPARE;
      end else begin
        where = MEM_STEP_IDLE;
      end
    end

    // Wait from each arrival to its rate point, and the operations before it
    if (armed && log != null) begin
      if (op) begin
        log.last_op_t = $time;
      end
      if (arrived) begin
        lhs_mem_rate_arrival a = new();
        a.arrive   = cycle;
        a.arrive_t = $time;
        a.pause    = rate_req.pause;
        log.arrivals.push_back(a);
      end
      if (log.arrivals.size() != 0 && !log.arrivals[$].taken) begin
        if (op) begin
          log.arrivals[$].op_seen = 1'b1;
          log.arrivals[$].last_op = cycle;
        end
        if (apply && rate_wait) begin
          log.arrivals[$].taken    = 1'b1;
          log.arrivals[$].taken_at = cycle;
        end
      end
    end

    if (op) begin
      session_ops++;
      if (in_pass) begin
        pass_ops++;
      end
    end
    if (read) begin
      last_read = cycle;
      read_seen = 1'b1;
    end
    phase_q = phase;
    index_q = index;
    wait_q  = rate_wait;
    return arrived;
  endfunction
endclass

// =============================================================================
// Test
// =============================================================================

class lhs_test_mem_cover extends lhs_test_mem;

  localparam int unsigned PHASE_SESSIONS = 16;
  localparam int unsigned AIM_DIV        = 12;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    case (name)
      "mem_cover_points": begin
        env.mbase[CUT_PART] = 200;
        env.level_budget[0] = 100;
        env.level_budget[1] = 260;
        env.sb.strict_timing = 1'b0;
        env.watchdog_cycles  = 3000000;
        setup_mem();
        run_fault_classes();
        run_outcomes();
        run_saturate();
        run_step_phases();
      end
      default: tb_error($sformatf("no memory cover test %s", name));
    endcase
  endtask

  // ===========================================================================
  // Fault classes, backgrounds and orders
  // ===========================================================================

  // One fault class per memory with repair off, every background, column
  // fast. The model must see each fault in the first fail.
  task run_fault_classes();
    lhs_mem_desc  d = new();
    lhs_session   s;
    lhs_mem_fault faults[$];

    faults.push_back(lhs_mem_fault::stuck_at(9, 2, 1'b1));
    faults.push_back(lhs_mem_fault::transition(14, 1, 1'b0));
    faults.push_back(lhs_mem_fault::coupling_inv(2, 3, 11, 3, 1'b1));
    faults.push_back(lhs_mem_fault::coupling_idem(7, 0, 20, 5, 1'b0, 1'b1));
    faults.push_back(lhs_mem_fault::decoder_fault(4, DEC_OTHER, 17));
    faults.push_back(lhs_mem_fault::row_fault(3, 1'b0));
    faults.push_back(lhs_mem_fault::io_fault(4, 1'b1));
    d.set_count(faults.size());
    d.march_c_minus();
    d.repair      = 1'b0;
    d.order       = 1'b0;
    d.backgrounds = 4'b1111;
    foreach (faults[i]) begin
      d.entry[i].set(i, 5, 8, i % 4, 1, 1, 1 + i % 4);
    end
    s = mem_session(1, d, 4);
    build_memories(s);
    foreach (faults[i]) begin
      s.mmodels[i].add_fault(faults[i]);
    end
    env.launch(s);
    foreach (faults[i]) begin
      expect_outcome(s, i, MEM_FAIL, $sformatf("fault class %0d", i));
    end
    env.wait_records(3000000);
  endtask

  // Row fast with repair on: a clean memory, a repair, a new spare that
  // fails its verify pass, a fault in a spare of PRIOR, too many fails for
  // the spares. Two sessions with repair off fail a memory. The sessions
  // select backgrounds 1 and 2, 3, and 2 alone, so that each background
  // holds a first fail.
  task run_outcomes();
    lhs_mem_desc d = new();
    lhs_session  s;
    lhs_repair_t prior;

    d.set_count(5);
    d.march_c_minus();
    d.repair      = 1'b1;
    d.order       = 1'b1;
    d.backgrounds = 4'b0110;
    d.entry[0].set(0, 4, 16, 1, 1, 1, 2);
    d.entry[1].set(1, 5, 8, 2, 1, 1, 3);
    d.entry[2].set(2, 5, 8, 1, 2, 0, 1);
    prior = '0;
    prior.io[0].valid     = 1'b1;
    prior.io[0].bit_index = 6'd3;
    d.entry[3].set(3, 5, 8, 0, 0, 2, 4, prior);
    d.entry[4].set(4, 4, 8, 0, 0, 0, 1);
    s = mem_session(4, d, 6);
    build_memories(s);
    s.mmodels[1].add_fault(lhs_mem_fault::stuck_at(13, 5, 1'b0));
    s.mmodels[2].add_fault(lhs_mem_fault::row_fault(6, 1'b1));
    s.mmodels[2].add_fault(lhs_mem_fault::spare_row_whole(0, 1'b0));
    s.mmodels[3].add_fault(lhs_mem_fault::spare_io_cell(0, 19, 1'b1));
    s.mmodels[4].add_fault(lhs_mem_fault::stuck_at(5, 1, 1'b1));
    env.launch(s);
    expect_outcome(s, 0, MEM_PASS, "clean memory");
    expect_outcome(s, 1, MEM_REPAIRED, "one stuck cell");
    expect_outcome(s, 2, MEM_REPAIRED, "failing new spare row");
    expect_outcome(s, 3, MEM_UNREPAIRABLE, "fault in the PRIOR spare IO");
    expect_outcome(s, 4, MEM_UNREPAIRABLE, "no spares");
    tb_check(s.mref.result[2].record.reruns != 0 && s.mref.result[2].record.bad_spares[0],
             $sformatf("the model gives no rerun for a failing new spare row: %s", s.mref.describe(2)));

    for (int g = 2; g < NUM_BACKGROUNDS; g++) begin
      d = one_memory(7, 4, 8);
      d.march_c_minus();
      d.repair      = 1'b0;
      d.order       = 1'b1;
      d.backgrounds = 4'(1 << (5 - g));
      s = mem_session(5, d, 4);
      build_memories(s);
      s.mmodels[0].add_fault(lhs_mem_fault::transition(3, 6, 1'b1));
      env.launch(s);
      expect_outcome(s, 0, MEM_FAIL, "repair off");
    end
    env.wait_records(3000000);
  endtask

  // A whole failing IO of a 65,536-word memory fails every read of (w0)
  // (r0), so FAIL_COUNT saturates
  task run_saturate();
    lhs_mem_desc d = one_memory(12, 16, 1);
    lhs_session  s;
    foreach (d.elem[e]) begin
      d.elem[e] = '0;
    end
    d.elements    = 2;
    d.elem[0]     = lhs_mem_desc::make_elem(1'b0, "w0");
    d.elem[1]     = lhs_mem_desc::make_elem(1'b1, "r0");
    d.repair      = 1'b0;
    d.order       = 1'b0;
    d.backgrounds = 4'b0001;
    s = mem_session(6, d, 4);
    build_memories(s);
    s.mmodels[0].add_fault(lhs_mem_fault::io_fault(0, 1'b1));
    env.launch(s);
    tb_check(s.mref.result[0].record.fail_count == 16'hffff,
             $sformatf("the model does not saturate FAIL_COUNT: %s", s.mref.describe(0)));
    env.wait_records(1500000);
  endtask

  // ===========================================================================
  // Pauses and throttles in each phase of an address step
  // ===========================================================================

  // Memories of two words and short elements over four backgrounds, so that
  // element and background boundaries and the gaps between passes come
  // often. Latencies 1 to 4, and a six-operation element, whose steps owe
  // idle cycles at divider 12 after their reads.
  function lhs_session phase_session();
    lhs_mem_desc d = new();
    lhs_session  s;
    d.set_count((lhs_mem_step_hits::sessions == 0) ? MEM_MAX : tb_range(8, MEM_MAX));
    lhs_mem_step_hits::sessions++;
    foreach (d.elem[e]) begin
      d.elem[e] = '0;
    end
    d.elements    = 4;
    d.elem[0]     = lhs_mem_desc::make_elem(1'b0, "w0");
    d.elem[1]     = lhs_mem_desc::make_elem(1'b0, "r0w1r1w0r0w1");
    d.elem[2]     = lhs_mem_desc::make_elem(1'b1, "r1");
    d.elem[3]     = lhs_mem_desc::make_elem(1'b1, "r1w0");
    d.repair      = 1'b1;
    d.order       = tb_chance(50);
    d.backgrounds = 4'b1111;
    for (int i = 0; i < int'(d.count); i++) begin
      d.entry[i].set(i, 1, tb_range(4, 16), 0, 1, 1, 1 + i % 4);
    end
    s = mem_session(CUT_PART, d, AIM_DIV);
    build_memories(s);
    for (int i = 0; i < int'(d.count); i += 2) begin
      s.mmodels[i].add_fault(lhs_mem_fault::stuck_at(tb_range(0, s.mmodels[i].words - 1), 0, tb_chance(50)));
    end
    return s;
  endfunction

  // Port of the cut partition. A pass starts with its first operation after
  // a repair write, and the times of its first three operations show its
  // divider.
  int unsigned     port_passes;
  int unsigned     port_pass_ops;
  int unsigned     port_pass_index;
  time             port_op_t[3];

  task automatic follow_port(virtual lhs_tb_mem_if mv);
    forever begin
      @(posedge mv.clk_i);
      if (mv.rep_we_o === 1'b1) begin
        port_pass_ops = 0;
      end else if (mv.mem_en_o === 1'b1 && (mv.mem_we_o === 1'b1 || mv.mem_re_o === 1'b1)) begin
        if (port_pass_ops == 0) begin
          port_passes++;
          port_pass_index = mv.mem_id_o;
        end
        if (port_pass_ops < 3) begin
          port_op_t[port_pass_ops] = $time;
        end
        port_pass_ops++;
      end
    end
  endtask

  // Cycles from a pass's first operation, at divider div and with no rate
  // change, in which an arrival falls in the given phase. The reads of a step
  // are compared once their data has passed the input register, so the two
  // cycles after the read latency are taken as the compare. The next step is
  // prepared ahead of its first operation, so only the middle of the owed
  // idle cycles is taken as idle.
  function void phase_offsets(lhs_mem_desc d, int unsigned index, int unsigned div, lhs_mem_step_e phase,
                              output int unsigned offsets[$]);
    int unsigned latency = d.entry[index].latency;
    int unsigned words = d.entry[index].words();
    int unsigned backgrounds = d.background_count();
    int unsigned start = 0;
    int unsigned last_read = 0;
    bit          read_seen = 1'b0;
    offsets.delete();
    for (int b = 0; b < int'(backgrounds); b++) begin
      for (int e = 0; e < int'(d.elements); e++) begin
        for (int a = 0; a < int'(words); a++) begin
          int unsigned count = d.elem[e].count;
          int unsigned length = (count * div + 3) / 4;
          for (int unsigned c = start; c < start + length; c++) begin
            int unsigned   j = c - start;
            lhs_mem_step_e where;
            if (j < count) begin
              if (j != count - 1) begin
                where = MEM_STEP_ISSUE;
              end else if (a != words - 1) begin
                where = MEM_STEP_BOUNDARY;
              end else if (e != d.elements - 1 || b + 1 >= backgrounds) begin
                where = MEM_STEP_ELEMENT;
              end else begin
                where = MEM_STEP_BACKGROUND;
              end
              if (!d.elem[e].op[j].write) begin
                last_read = c;
                read_seen = 1'b1;
              end
            end else if (!read_seen) begin
              continue;
            end else if (c - last_read <= latency) begin
              where = MEM_STEP_READS;
            end else if (c - last_read <= latency + 2) begin
              where = MEM_STEP_COMPARE;
            end else if (c - last_read >= latency + 4 && c + 4 <= start + length) begin
              where = MEM_STEP_IDLE;
            end else begin
              continue;
            end
            if (where == phase) begin
              offsets.push_back(c);
            end
          end
          start += length;
        end
      end
    end
    if (phase == MEM_STEP_BETWEEN) begin
      offsets.push_back(start + latency + 8);
    end
  endfunction

  // Missing bin with the fewest tries, pauses first
  function bit next_bin(int unsigned tries[2][MEM_STEP_PHASES], output bit pause, output lhs_mem_step_e phase);
    int unsigned best = 0;
    bit          found = 1'b0;
    for (int k = 1; k >= 0; k--) begin
      for (int ph = 0; ph < int'(MEM_STEP_PHASES); ph++) begin
        if (ph != MEM_STEP_START && lhs_mem_step_hits::count[k][ph] == 0 && (!found || tries[k][ph] < best)) begin
          found = 1'b1;
          best  = tries[k][ph];
          pause = k[0];
          phase = lhs_mem_step_e'(ph);
        end
      end
    end
    return found;
  endfunction

  // Each cut is aimed at a phase that has not yet seen its kind of rate
  // change. Once the session runs at its divider of 12, seen from the first
  // operations of a pass, the request is timed from the pass's first
  // operation so that it reaches the memory BIST unit in that phase. The
  // latency from the request to the unit is measured on every cut and its
  // mean is used for the next, so a miss by the clock crossings is tried
  // again on a later pass.
  localparam int unsigned MAX_CUTS = 600;

  task run_step_phases();
    virtual lhs_tb_mem_if mv = env.parts[CUT_PART].mvif;
    int unsigned          cuts = 0;
    int unsigned          aimed_hits = 0;
    int unsigned          tries[2][MEM_STEP_PHASES];
    time                  period;
    time                  t_edge;
    time                  latency_sum = 0;
    int unsigned          latency_count = 0;
    time                  step_cycles = (AIM_DIV + 3) / 4;

    lhs_mem_unit_log::enabled = 1'b1;
    foreach (tries[k, ph]) begin
      tries[k][ph] = 0;
    end
    fork
      follow_port(mv);
    join_none

    for (int n = 0; n < int'(PHASE_SESSIONS) && !lhs_mem_step_hits::all_hit() && cuts < MAX_CUTS; n++) begin
      lhs_session s = phase_session();
      env.launch(s);
      @(posedge mv.clk_i);
      t_edge = $time;
      @(posedge mv.clk_i);
      period = $time - t_edge;
      while (s.t_record == 0 && !s.ended && !lhs_mem_step_hits::all_hit() && cuts < MAX_CUTS) begin
        bit                  pause;
        lhs_mem_step_e       phase;
        int unsigned         offsets[$];
        int unsigned         passes;
        int unsigned         index;
        time                 t0;
        time                 latency;
        time                 t_fire;
        time                 t_call;
        bit                  fired;
        int unsigned         counts_before[2][MEM_STEP_PHASES];
        lhs_mem_unit_log     l;
        lhs_mem_rate_arrival arrived[$];
        string               hit;

        if (!next_bin(tries, pause, phase)) begin
          break;
        end
        latency = (latency_count != 0) ? latency_sum / latency_count : 60 * period;

        // A pass at the divider of 12 whose phase lies far enough ahead
        passes = port_passes;
        fired  = 1'b0;
        while (!fired && s.t_record == 0 && !s.ended) begin
          while (port_passes == passes && s.t_record == 0 && !s.ended) begin
            @(posedge mv.clk_i);
          end
          passes = port_passes;
          index  = port_pass_index;
          while (port_passes == passes && port_pass_ops < 3 && s.t_record == 0 && !s.ended) begin
            @(posedge mv.clk_i);
          end
          if (port_passes != passes || port_pass_ops < 3 || index >= s.mdesc.count) begin
            continue;
          end
          t0 = port_op_t[0];
          if (port_op_t[1] - t0 != step_cycles * period || port_op_t[2] - t0 != 2 * step_cycles * period) begin
            continue;
          end
          phase_offsets(s.mdesc, index, AIM_DIV, phase, offsets);
          foreach (offsets[i]) begin
            t_fire = t0 + offsets[i] * period;
            if (t_fire >= $time + latency + period) begin
              t_fire -= latency;
              fired = 1'b1;
              break;
            end
          end
        end
        if (!fired) begin
          break;
        end

        // The cut, then the budget back
        foreach (counts_before[k, ph]) begin
          counts_before[k][ph] = lhs_mem_step_hits::count[k][ph];
        end
        tries[pause][phase]++;
        #(t_fire - $time);
        t_call = $time;
        env.pwr.request(pause ? 0 : 1);
        cuts++;
        l = lhs_mem_unit_log::find(s.mdesc);
        if (l != null) begin
          l.arrivals_after(t_call, arrived);
        end
        hit = "none";
        foreach (counts_before[k, ph]) begin
          if (lhs_mem_step_hits::count[k][ph] != counts_before[k][ph]) begin
            lhs_mem_step_e where = lhs_mem_step_e'(ph);
            hit = where.name();
          end
        end
        if (arrived.size() != 0) begin
          time seen = arrived[0].arrive_t;
          time aim  = t_fire + latency;
          latency_sum += seen - t_call;
          latency_count++;
          tb_info($sformatf("memory step phases: %s aimed at %s in memory %0d, reached the unit %0d cycles from the request and %0d cycles %s the aim, in %s",
                            pause ? "pause" : "throttle", phase.name(), index, (seen - t_call) / period,
                            ((seen > aim) ? seen - aim : aim - seen) / period, (seen >= aim) ? "after" : "before",
                            hit));
        end
        if (lhs_mem_step_hits::count[pause][phase] != counts_before[pause][phase]) begin
          aimed_hits++;
        end
        env.pwr.request(NUM_LEVELS - 1);
        repeat (tb_range(20, 200)) @(posedge mv.clk_i);
      end
      env.wait_records(3000000);
    end
    tb_info($sformatf("memory step phases after %0d cuts, %0d on their aim: pauses %p, throttles %p", cuts, aimed_hits,
                      lhs_mem_step_hits::count[1], lhs_mem_step_hits::count[0]));
    tb_check(lhs_mem_step_hits::all_hit(),
             $sformatf("no pause or throttle seen in:%s", lhs_mem_step_hits::missing()));
  endtask

endclass

// Tests of this file by name, then those of the closure file, or null
function automatic lhs_test_base lhs_mem_cover_test(string name, lhs_env env);
  lhs_test_mem_cover t;
  if (name != "mem_cover_points") begin
    return lhs_mem_closure_test(name, env);
  end
  t = new(env, name);
  return t;
endfunction

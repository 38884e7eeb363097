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
  // idle cycles at divider 8 after their reads.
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
    s = mem_session(CUT_PART, d, 8);
    build_memories(s);
    for (int i = 0; i < int'(d.count); i += 2) begin
      s.mmodels[i].add_fault(lhs_mem_fault::stuck_at(tb_range(0, s.mmodels[i].words - 1), 0, tb_chance(50)));
    end
    return s;
  endfunction

  // Cuts at random times while each session runs, the first soon after the
  // launch, until every phase has seen both a pause and a throttle
  task run_step_phases();
    virtual lhs_tb_mem_if mv = env.parts[CUT_PART].mvif;
    int unsigned          cuts = 0;

    for (int n = 0; n < int'(PHASE_SESSIONS) && !lhs_mem_step_hits::all_hit(); n++) begin
      lhs_session s = phase_session();
      env.launch(s);
      repeat (tb_range(0, 60)) @(posedge mv.clk_i);
      while (s.t_record == 0 && !s.ended) begin
        env.pwr.request(tb_chance(50) ? 0 : 1);
        repeat (tb_range(10, 120)) @(posedge mv.clk_i);
        env.pwr.request(NUM_LEVELS - 1);
        cuts++;
        repeat (tb_range(1, 90)) @(posedge mv.clk_i);
      end
      env.wait_records(3000000);
    end
    tb_info($sformatf("memory step phases after %0d cuts: pauses %p, throttles %p", cuts,
                      lhs_mem_step_hits::count[1], lhs_mem_step_hits::count[0]));
    tb_check(lhs_mem_step_hits::all_hit(),
             $sformatf("no pause or throttle seen in:%s", lhs_mem_step_hits::missing()));
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_mem_cover_test(string name, lhs_env env);
  lhs_test_mem_cover t;
  if (name != "mem_cover_points") begin
    return null;
  end
  t = new(env, name);
  return t;
endfunction

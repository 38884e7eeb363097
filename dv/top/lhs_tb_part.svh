// =============================================================================
// lhs_tb_part.svh
// Partition model with 256 scan chains
// =============================================================================

// ===========================================================================
// Quiesce behaviour and pause landings
// ===========================================================================

typedef enum int {
  PAUSE_SHIFT         = 0,
  PAUSE_BEFORE_LAUNCH = 1,
  PAUSE_BETWEEN_PAIRS = 2,
  PAUSE_WINDOW_TAIL   = 3
} lhs_pause_e;

typedef enum int {
  QACK_NORMAL = 0,
  QACK_NEVER  = 1,
  QACK_LATE   = 2
} lhs_qack_e;

// ===========================================================================
// Sequencer edges of one request, in partition cycles as sampled
// ===========================================================================

class lhs_seq_times;
  longint unsigned req_rise;
  longint unsigned ack_seen;
  longint unsigned clamp_rise;
  longint unsigned first_scan;
  longint unsigned first_mem;
  longint unsigned reset_rise;
  longint unsigned reset_fall;
  longint unsigned clamp_fall;
  longint unsigned req_fall;
  bit              por_cut;
endclass

// ===========================================================================
// Address steps at the memory port
// ===========================================================================

// Operations on consecutive cycles form a burst. Above divider 4 every step
// owes idle cycles, so a burst is one step. At divider 4 steps follow without
// a gap and a burst holds many steps. A burst's divider is known once the next
// burst starts: a step of n operations at divider d lasts ceil(n x d / 4)
// cycles, and a rate change can only lengthen it (MBS-15). A gap longer than
// HOLD_CYCLES is a pause or the end of testing, and the rate is then not
// carried into the next burst.
class lhs_mem_steps;

  localparam int unsigned HOLD_CYCLES = 48;

  int unsigned     burst_ops;
  longint unsigned burst_start;
  time             burst_t;
  longint unsigned last_op;
  longint unsigned ops;

  // Last closed step: operations, length, divider range, start time
  bit              have_step;
  int unsigned     step_ops;
  int unsigned     step_len;
  int unsigned     div_lo;
  int unsigned     div_hi;
  time             step_t;
  bit              step_ended;

  // Largest divider that the operation rate allows, so that the price is
  // never above the true one
  static function int unsigned slowest_div(int unsigned n, int unsigned len);
    int unsigned d;
    if (n > MARCH_OPS_MAX) begin
      return DIV_MIN;
    end
    d = (4 * len) / n;
    return (d < DIV_MIN) ? DIV_MIN : (d > DIV_MAX) ? DIV_MAX : d;
  endfunction

  // Smallest divider whose owed idle cycles fill the step without slack
  static function int unsigned fastest_div(int unsigned n, int unsigned len);
    if (n > MARCH_OPS_MAX) begin
      return DIV_MIN;
    end
    for (int unsigned d = DIV_MIN; d <= DIV_MAX; d++) begin
      if ((n * d + 3) / 4 >= len) begin
        return d;
      end
    end
    return DIV_MAX;
  endfunction

  // One partition cycle. Returns 1 when a step closed at this edge.
  function bit sample(bit op, longint unsigned cycle);
    bit closed = 1'b0;
    if (burst_ops != 0 && !op && cycle - last_op > HOLD_CYCLES) begin
      close(0);
      burst_ops = 0;
      closed    = 1'b1;
    end
    if (op) begin
      if (burst_ops != 0 && last_op == cycle - 1) begin
        burst_ops++;
      end else begin
        if (burst_ops != 0) begin
          close(int'(cycle - burst_start));
          closed = 1'b1;
        end
        burst_ops   = 1;
        burst_start = cycle;
        burst_t     = $time;
      end
      last_op = cycle;
      ops++;
    end
    return closed;
  endfunction

  // A length of 0 closes the last burst before a long gap. Its owed idle
  // cycles are unknown, so it is priced at divider 16 for the longest step
  // that its operations can make.
  function void close(int unsigned len);
    have_step  = 1'b1;
    step_ops   = burst_ops;
    step_t     = burst_t;
    step_ended = (len == 0);
    if (len == 0) begin
      step_len = (burst_ops > MARCH_OPS_MAX) ? burst_ops : (burst_ops * DIV_MAX + 3) / 4;
      div_lo   = (burst_ops > MARCH_OPS_MAX) ? DIV_MIN : DIV_MAX;
      div_hi   = div_lo;
    end else begin
      step_len = len;
      div_lo   = slowest_div(burst_ops, len);
      div_hi   = fastest_div(burst_ops, len);
    end
  endfunction

  function void restart();
    burst_ops = 0;
    have_step = 1'b0;
  endfunction

  // Divider drawn now, for a check without lag, or 0 with no draw. An open
  // step is priced from its operations and the cycles it has lasted, and
  // never faster than the step before it.
  function int unsigned div_now(longint unsigned cycle);
    int unsigned elapsed;
    int unsigned d;
    if (burst_ops == 0) begin
      return 0;
    end

    // A burst of many steps runs at divider 4 while it lasts. Once it ends,
    // its last step owes at most the idle cycles of six operations at
    // divider 16.
    if (burst_ops > MARCH_OPS_MAX) begin
      if (last_op + 1 >= cycle) begin
        return DIV_MIN;
      end
      return (cycle - last_op > (MARCH_OPS_MAX * DIV_MAX + 3) / 4) ? 0 : DIV_MAX;
    end
    elapsed = int'(cycle - burst_start);
    if (elapsed >= (burst_ops * DIV_MAX + 3) / 4) begin
      return 0;
    end
    if (!have_step) begin
      return DIV_MAX;
    end
    d = slowest_div(burst_ops, (elapsed < burst_ops) ? burst_ops : elapsed);
    return (div_lo > d) ? div_lo : d;
  endfunction

endclass

// ===========================================================================
// Partition model
// ===========================================================================

class lhs_part_model;

  virtual lhs_part_if  vif;
  int unsigned         part;
  lhs_part_func        func;

  // Chains: one ring of 16-bit words per group, cell 0 at the scan input
  logic [15:0]         ring  [NUM_GROUPS][MAX_CHAIN_LEN];
  logic [15:0]         xring [NUM_GROUPS][MAX_CHAIN_LEN];
  int unsigned         head  [NUM_GROUPS];
  int unsigned         len;
  bit                  x_enable;
  bit                  broken;
  int unsigned         broken_chain;
  bit                  out_dirty;

  // Quiesce answer
  lhs_qack_e           qack_mode;
  int unsigned         qack_min;
  int unsigned         qack_max;
  int unsigned         qack_late;
  int unsigned         qack_countdown;
  int unsigned         qdrop_countdown;

  // Observation
  longint unsigned     cycle;
  int unsigned         shifts[NUM_GROUPS];
  int unsigned         captures_full;
  int unsigned         captures_half;
  int unsigned         violations;
  bit                  loading;
  logic [255:0]        load_q[$][];
  bit                  keep_loads;
  bit                  running;
  int unsigned         sessions_seen;

  // Shift periods: group offsets from group 0, measured divider
  longint unsigned     period_start;
  int                  period_off[NUM_GROUPS];
  logic [255:0]        period_in;
  bit                  in_period;
  int unsigned         shift_period;
  longint unsigned     last_shift_cycle;
  bit                  shifting_run;
  int unsigned         periods;
  int unsigned         target_div;
  bit                  first_period;
  int unsigned         prev_div;
  longint unsigned     prev_end;
  int unsigned         incomplete_periods;

  // Capture windows
  bit                  prev_scan_en;
  bit                  in_window;
  longint unsigned     last_pulse;
  string               pulse_seq;
  string               pulse_log[$];
  int unsigned         tail_log[$];

  // Chain-input toggles between consecutive shifts of each group. The
  // first shift of each group in a session has no predecessor and is not
  // counted.
  logic [15:0]         last_in[NUM_GROUPS];
  bit                  first_in[NUM_GROUPS];
  longint unsigned     toggle_bits;
  longint unsigned     toggle_total;

  // Pauses seen at the ports, by where they landed. A pause stretches a gap
  // that is exact without one (PAR-12, PAR-14, PAR-15).
  longint unsigned     last_active;
  int unsigned         pause_flush;
  int unsigned         pause_first_load;
  int unsigned         pause_overlap;
  int unsigned         pause_final_unload;
  int unsigned         pause_before_launch;
  int unsigned         pause_between_pairs;
  int unsigned         pause_window_tail;
  lhs_pause_e          last_pause_kind;
  int unsigned         last_pause_window;

  // LOC pairs of the open window, per domain: launch pulse and the cells
  // before it
  bit                  loc_open[2];
  longint unsigned     loc_cycle[2];
  logic [255:0]        loc_full_c[];
  logic [255:0]        loc_full_x[];
  logic [255:0]        loc_half_c[];
  logic [255:0]        loc_half_x[];

  // LOS launch edges: the last one, the cells before it, and whether scan
  // enable has been high since
  bit                  have_launch;
  longint unsigned     launch_cycle;
  bit                  scan_high_since;
  logic [255:0]        launch_c[];
  logic [255:0]        launch_x[];
  longint unsigned     last_scan_low;

  // Budget falls and commits, set by the environment. A launch period is
  // timed exactly only in a session at its target divider with none since
  // its start.
  time                 rate_event_t;
  time                 sess_t0;

  // LOS observations: launch edges, those timed exactly, launch periods
  // restarted by a rate or a pause, and timing errors
  int unsigned         launch_edges;
  int unsigned         launch_exact;
  int unsigned         launch_restarts;
  int unsigned         launch_pauses;
  int unsigned         at_speed_errors;
  int unsigned         slow_seen;

  // Memory port: collar, operations and mem_en_o cycles
  virtual lhs_tb_mem_if mvif;
  lhs_mem_collar       collar;
  lhs_mem_steps        steps;
  longint unsigned     mem_en_cycles;

  // Sessions pushed for this partition, applied when their request rises
  lhs_session          sess_q[$];
  lhs_session          cur_sess;
  lhs_session          template;
  lhs_session          template_runs[$];

  // Sequencer edges of the current request
  lhs_seq_times        cur;
  lhs_seq_times        seq_log[$];
  bit                  prev_req;
  bit                  prev_clamp;
  bit                  prev_reset;

  // Set before run() when the testbench module calls the clock functions
  bit                  clocked_from_tb;
  bit                  clocked;

  function new(virtual lhs_part_if vif, int unsigned part, lhs_part_func func);
    this.vif       = vif;
    this.part      = part;
    this.func      = func;
    this.len       = 16;
    this.qack_mode = QACK_NORMAL;
    this.qack_min  = 1;
    this.qack_max  = 40;
    this.qack_late = 70000;
    foreach (head[g]) begin
      head[g] = 0;
    end
    this.steps = new();
    randomize_cells();
  endfunction

  function void attach_memory(virtual lhs_tb_mem_if mvif);
    this.mvif   = mvif;
    this.collar = new(mvif, $sformatf("collar %0d", part));
  endfunction

  // ---------------------------------------------------------------------------
  // Chain access
  // ---------------------------------------------------------------------------

  // A session starts from chain contents that the model knows, because a
  // LOS launch of the first pattern shifts the old cell 0 into the last cell
  function void set_length(int unsigned l);
    len       = l;
    out_dirty = 1'b1;
    foreach (head[g]) begin
      head[g] = 0;
    end
    randomize_cells();
    for (int i = 0; i < len && func != null; i++) begin
      logic [255:0] v = func.initial_cell(i);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        ring[g][i] = v[g*16+:16];
      end
    end
  endfunction

  function void randomize_cells();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int i = 0; i < MAX_CHAIN_LEN; i++) begin
        ring[g][i]  = 16'($urandom);
        xring[g][i] = '0;
      end
    end
  endfunction

  function int unsigned phys(int unsigned g, int unsigned i);
    return (head[g] + i) % len;
  endfunction

  function void get_cells(output logic [255:0] cells[], output logic [255:0] xs[]);
    cells = new[len];
    xs    = new[len];
    for (int i = 0; i < len; i++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        cells[i][g*16+:16] = ring[g][phys(g, i)];
        xs[i][g*16+:16]    = xring[g][phys(g, i)];
      end
    end
  endfunction

  function void put_cells(logic [255:0] cells[], logic [255:0] xs[]);
    for (int i = 0; i < len; i++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        ring[g][phys(g, i)]  = cells[i][g*16+:16];
        xring[g][phys(g, i)] = xs[i][g*16+:16];
      end
    end
  endfunction

  function logic [255:0] scan_out();
    logic [255:0] v;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [15:0] d = ring[g][phys(g, len - 1)];
      logic [15:0] x = xring[g][phys(g, len - 1)];
      for (int k = 0; k < 16; k++) begin
        v[g*16+k] = x[k] ? 1'bx : d[k];
      end
    end
    if (broken) begin
      v[broken_chain] = 1'b0;
    end
    return v;
  endfunction

  function void shift_group(int unsigned g, logic [15:0] din);
    head[g]             = (head[g] + len - 1) % len;
    ring[g][head[g]]    = din;
    xring[g][head[g]]   = '0;
    if ($isunknown(din)) begin
      tb_error($sformatf("partition %0d: unknown chain input on group %0d", part, g));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-edge behaviour
  // ---------------------------------------------------------------------------

  task run();
    vif.quiesce_ack <= 1'b0;
    vif.chain_out   <= scan_out();
    if (clocked_from_tb) begin
      if (collar != null) begin
        collar.start();
      end
      clocked = 1'b1;
      return;
    end
    if (collar != null) begin
      fork
        collar.run();
      join_none
    end
    forever begin
      @(posedge vif.clk_i);
      cycle++;
      step();
    end
  endtask

  // Edges of the partition clock once run() has started, collar first
  function void clock_rise();
    if (!clocked) begin
      return;
    end
    if (collar != null) begin
      collar.clock_rise();
    end
    cycle++;
    step();
  endfunction

  function void clock_fall();
    if (clocked && collar != null) begin
      collar.clock_fall();
    end
  endfunction

  function void clock_settled();
    if (clocked && collar != null) begin
      collar.clock_settled();
    end
  endfunction

  function void step();
    bit           isolated;
    bit           any_shift;
    bit           launch_edge;
    bit           cap_full;
    bit           cap_half;
    bit           scan_en;
    logic [255:0] cells[];
    logic [255:0] xs[];

    scan_en   = vif.scan_en === 1'b1;
    isolated  = vif.quiesce_req === 1'b1 && vif.quiesce_ack === 1'b1
                && vif.clamp === 1'b1 && vif.part_reset === 1'b0;
    any_shift = scan_en && (|vif.shift_en) === 1'b1;
    cap_full  = vif.capture_full === 1'b1;
    cap_half  = vif.capture_half === 1'b1;

    sequencer_edges();
    memory_port();

    // Shift or capture only while isolated
    if ((any_shift || cap_full || cap_half) && !isolated) begin
      violations++;
      tb_error($sformatf("PAR-3: partition %0d %s while not quiesced and clamped (req %b ack %b clamp %b reset %b)",
                         part, any_shift ? "shifts" : "captures", vif.quiesce_req, vif.quiesce_ack,
                         vif.clamp, vif.part_reset));
    end
    if ($isunknown({vif.scan_en, vif.shift_en, vif.capture_full, vif.capture_half})
        && vif.rst_n === 1'b1 && vif.por_n === 1'b1) begin
      tb_error($sformatf("partition %0d: unknown scan or capture enable", part));
    end

    if (any_shift || cap_full || cap_half) begin
      last_active = cycle;
    end

    if ((cap_full || cap_half) && scan_en) begin
      tb_error($sformatf("PAR-14: partition %0d capture enable high with scan enable", part));
    end
    if (have_launch && cycle > launch_cycle && scan_en) begin
      scan_high_since = 1'b1;
    end

    // Window start and end
    if (!scan_en && prev_scan_en) begin
      close_period();
      note_load_end();
      loc_open     = '{1'b0, 1'b0};
      in_window    = 1'b1;
      last_pulse   = cycle;
      pulse_seq    = "";
      shifting_run = 1'b0;
    end
    if (scan_en && !prev_scan_en && in_window) begin
      in_window = 1'b0;
      if (pulse_seq.len() != 0) begin
        pulse_log.push_back(pulse_seq);
        tail_log.push_back(int'(cycle - last_pulse));
        note_window(pulse_seq, int'(cycle - last_pulse));
      end
      pulse_seq = "";
    end
    prev_scan_en = scan_en;

    // Shift
    launch_edge = 1'b0;
    if (any_shift && vif.shift_en[0] === 1'b1) begin
      launch_edge = launch_check((&vif.shift_en) === 1'b1);
    end
    if (any_shift) begin
      loading = 1'b1;
      if (launch_edge) begin
        close_period();
        get_cells(launch_c, launch_x);
        have_launch      = 1'b1;
        launch_cycle     = cycle;
        scan_high_since  = 1'b0;
        last_shift_cycle = cycle;
        shifting_run     = 1'b1;
      end else if (vif.shift_en[0] === 1'b1) begin
        close_period();
        note_shift_gap();
        shift_period = divider_bound($countones(vif.shift_en));
        in_period    = 1'b1;
        period_start = cycle;
        period_in    = vif.chain_in;
        foreach (period_off[g]) begin
          period_off[g] = -1;
        end
        last_shift_cycle = cycle;
        shifting_run     = 1'b1;
      end else if (in_period && vif.chain_in !== period_in) begin
        tb_error($sformatf("PAR-11: partition %0d chain inputs changed within a shift period", part));
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (vif.shift_en[g] === 1'b1) begin
          if (in_period) begin
            if (period_off[g] >= 0) begin
              tb_error($sformatf("PAR-9.2: partition %0d group %0d shifted twice in one period", part, g));
            end
            period_off[g] = int'(cycle - period_start);
          end
          shift_group(g, vif.chain_in[g*16+:16]);
          if (!first_in[g]) begin
            toggle_bits  += $countones(last_in[g] ^ vif.chain_in[g*16+:16]);
            toggle_total += 16;
          end
          first_in[g] = 1'b0;
          last_in[g]  = vif.chain_in[g*16+:16];
          shifts[g]++;
        end
      end
      if (vif.shift_en[15] === 1'b1) begin
        close_period();
      end
    end

    // Capture, the load is complete at the first pulse of a window
    if (cap_full || cap_half) begin
      if (loading) begin
        loading = 1'b0;
        if (keep_loads) begin
          get_cells(cells, xs);
          load_q.push_back(cells);
        end
      end
      pulse_seq  = {pulse_seq, $sformatf("%s%0d,", cap_full ? "F" : "H", int'(cycle - last_pulse))};
      last_pulse = cycle;
      get_cells(cells, xs);
      if (cap_full) begin
        capture_pulse(cells, xs, 1'b0);
        captures_full++;
      end
      if (cap_half) begin
        capture_pulse(cells, xs, 1'b1);
        captures_half++;
      end
      put_cells(cells, xs);
    end
    if (!scan_en) begin
      last_scan_low = cycle;
    end

    if (any_shift || cap_full || cap_half || out_dirty) begin
      vif.chain_out <= scan_out();
      out_dirty = 1'b0;
    end

    // Quiesce acknowledge
    if (vif.quiesce_req === 1'b1 && vif.quiesce_ack !== 1'b1) begin
      if (qack_countdown == 0) begin
        case (qack_mode)
          QACK_NORMAL: qack_countdown = tb_range(qack_min, qack_max);
          QACK_LATE:   qack_countdown = qack_late;
          default:     qack_countdown = '1;
        endcase
      end else if (qack_countdown != '1) begin
        qack_countdown--;
        if (qack_countdown == 0) begin
          vif.quiesce_ack <= 1'b1;
        end
      end
    end else if (vif.quiesce_req !== 1'b1) begin
      qack_countdown = 0;
      if (vif.quiesce_ack === 1'b1) begin
        if (qdrop_countdown == 0) begin
          qdrop_countdown = tb_range(1, 20);
        end else begin
          qdrop_countdown--;
          if (qdrop_countdown == 0) begin
            vif.quiesce_ack <= 1'b0;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Launch and capture timing
  // ---------------------------------------------------------------------------

  function bit session_los();
    return cur_sess != null && cur_sess.is_los();
  endfunction

  // Called at every cycle in which group 0 shifts. Returns 1 at a LOS launch
  // edge. PAR-32: the last shift period of every load of a LOS session
  // shifts all 16 groups in its last cycle only, and no other period does.
  function bit launch_check(bit all_groups);
    int  m;
    int  l;
    bit  want;
    m    = (cur_sess != null && cur_sess.started && !cur_sess.is_memory()) ? session_periods() : -1;
    l    = (cur_sess != null) ? int'(cur_sess.chain_len) : 1;
    want = session_los() && m >= 0 && m < int'(cur_sess.pattern_count) * l && (m % l) == l - 1;
    if (all_groups && !want) begin
      tb_error($sformatf("PAR-32: partition %0d shifts all 16 groups at once outside a launch edge (period %0d)",
                         part, m));
      return 1'b0;
    end
    if (!all_groups && want) begin
      tb_error($sformatf("PAR-32: partition %0d staggers the last shift period of load %0d instead of a launch",
                         part, m / l));
      return 1'b0;
    end
    if (want) begin
      launch_period(l);
    end
    return want;
  endfunction

  // The launch period of a load of two or more periods starts right after
  // the period before it. It lasts d + dead_before cycles with scan enable
  // high. A rate taken in it restarts it, which lengthens it, and a raise
  // or throttle taken at its first cycle changes d.
  function void launch_period(int l);
    int unsigned span;
    int          extra;
    bit          quiet;
    launch_edges++;

    // A launch period alone starts where scan enable rises after the window,
    // or later after a stall with scan enable high
    if (l < 2 || first_period) begin
      span = int'(cycle - last_scan_low);
      launch_price(int'(span) - int'(cur_sess.dead_before));
      if (l < 2 && span < int'(target_div) + int'(cur_sess.dead_before)) begin
        tb_error($sformatf("PAR-32: partition %0d launch period of %0d cycles, below divider %0d plus dead_before %0d",
                           part, span, target_div, cur_sess.dead_before));
      end
      return;
    end
    span  = int'(cycle - prev_end) + 1;
    extra = int'(span) - int'(cur_sess.dead_before);
    launch_price(extra);
    if (last_scan_low >= prev_end) begin
      tb_error($sformatf("PAR-32: partition %0d scan enable low inside a launch period", part));
    end
    quiet = prev_div == target_div && rate_event_t < sess_t0 && !cur_sess.reserve_seen;
    if (quiet) begin
      launch_exact++;
      if (extra != int'(prev_div)) begin
        tb_error($sformatf("PAR-32: partition %0d launch period of %0d cycles, expected %0d (divider %0d, dead_before %0d)",
                           part, span, prev_div + cur_sess.dead_before, prev_div, cur_sess.dead_before));
      end
    end else if (extra < int'(target_div)) begin
      tb_error($sformatf("PAR-32: partition %0d launch period of %0d cycles, below divider %0d plus dead_before %0d",
                         part, span, target_div, cur_sess.dead_before));
    end else if (extra > int'(prev_div) && extra != DIV_MAX) begin
      if (extra > 2 * DIV_MAX + 8) begin
        launch_pauses++;
      end else begin
        launch_restarts++;
      end
    end
  endfunction

  // The window after a launch edge is priced at the divider that the launch
  // period's length gives. A restarted period ran at a smaller divider than
  // its length, so the price is never above the true one.
  function void launch_price(int extra);
    shift_period = (extra > int'(DIV_MAX)) ? DIV_MAX : (extra < int'(DIV_MIN)) ? DIV_MIN : extra;
  endfunction

  // One capture pulse, counting slow nodes seen late
  function void capture_pulse(ref logic [255:0] cells[], ref logic [255:0] xs[], input bit half);
    int unsigned gap  = half ? 2 : 1;
    int unsigned hits = func.slow_hits;
    capture_func(cells, xs, half, gap);
    slow_seen += func.slow_hits - hits;
  endfunction

  // PAR-33: in a LOS session every pulse comes one domain period after the
  // launch edge with scan enable low in between, and sees the launch at
  // speed. A LOC pulse launches or captures a pair, whose capture is at
  // speed when it comes one domain period after the launch pulse.
  function void capture_func(ref logic [255:0] cells[], ref logic [255:0] xs[], input bit half,
                             input int unsigned gap);
    bit at_speed;
    if (session_los()) begin
      at_speed = have_launch && !scan_high_since && cycle - launch_cycle == gap;
      if (!at_speed) begin
        at_speed_errors++;
        tb_error($sformatf("PAR-33: partition %0d %s capture %0d cycles after the launch edge%s, expected %0d",
                           part, half ? "half-rate" : "full-rate", cycle - launch_cycle,
                           scan_high_since ? " with scan enable high since" : "", gap));
      end
      func.pulse(cells, xs, len, half, x_enable, launch_c, launch_x, at_speed);
      return;
    end
    if (!loc_open[half]) begin
      if (half) begin
        loc_half_c = cells;
        loc_half_x = xs;
      end else begin
        loc_full_c = cells;
        loc_full_x = xs;
      end
      loc_cycle[half] = cycle;
      loc_open[half]  = 1'b1;
      func.pulse(cells, xs, len, half, x_enable, cells, xs, 1'b0);
      return;
    end
    loc_open[half] = 1'b0;
    at_speed       = cycle - loc_cycle[half] == gap;
    if (half) begin
      func.pulse(cells, xs, len, half, x_enable, loc_half_c, loc_half_x, at_speed);
    end else begin
      func.pulse(cells, xs, len, half, x_enable, loc_full_c, loc_full_x, at_speed);
    end
  endfunction

  // Memory port activity, sampled at the edge
  function void memory_port();
    bit en;
    bit op;
    if (mvif == null) begin
      return;
    end
    en = mvif.mem_en_o === 1'b1;
    op = en && (mvif.mem_we_o === 1'b1 || mvif.mem_re_o === 1'b1);
    if (en) begin
      mem_en_cycles++;
      if (cur != null && cur.first_mem == 0) begin
        cur.first_mem = cycle;
      end
    end
    void'(steps.sample(op, cycle));
  endfunction

  // A memory session's memories replace the collar's when its request
  // rises. Each repair register keeps its value, since only the power-on
  // reset clears it. The collar works on copies, so a template's memories
  // start every run from the same state.
  function void install_memories(lhs_session s);
    lhs_repair_t kept[int unsigned];
    foreach (collar.mems[id]) begin
      kept[id] = collar.mems[id].repair;
    end
    collar.clear();
    foreach (s.mmodels[i]) begin
      lhs_mem_model m = s.mmodels[i].clone();
      m.repair = kept.exists(m.id) ? kept[m.id] : '0;
      collar.add_memory(m);
    end
  endfunction

  // The chains take the next session's length when its request rises
  function void start_session();
    lhs_session s;
    int         at;
    if (sess_q.size() == 0 && template == null) begin
      return;
    end

    // A refused LOS session never raises the request, so it is passed over
    at = 0;
    while (at < sess_q.size() && sess_q[at].los_refused()) begin
      at++;
    end
    if (at < sess_q.size()) begin
      s = sess_q[at];
      sess_q.delete(at);
    end else if (sess_q.size() != 0) begin
      s = sess_q.pop_front();
    end else begin
      s = new template;
      template_runs.push_back(s);
    end
    // A power-on reset ends a session without the fall of its request, so a
    // capture window that it cut is closed here and stays with that session
    close_cut_window();
    cur_sess = s;
    steps.restart();
    if (s.is_memory()) begin
      if (collar != null) begin
        install_memories(s);
        s.rep_base = collar.rep_q.size();
      end
      s.started       = 1'b1;
      s.base_shifts   = shifts[0];
      s.base_windows  = pulse_log.size();
      s.base_seq      = seq_log.size();
      s.base_incomplete = incomplete_periods;
      s.base_mem_ops  = steps.ops;
      s.mem_en_cycles = mem_en_cycles;
      return;
    end
    set_length(s.chain_len);
    loc_open     = '{1'b0, 1'b0};
    have_launch  = 1'b0;
    sess_t0      = $time;
    x_enable     = s.x_enable;
    broken       = (s.broken_chain >= 0);
    broken_chain = (s.broken_chain >= 0) ? s.broken_chain : 0;
    target_div   = (s.target_div < DIV_MIN) ? DIV_MIN : s.target_div;
    first_period = 1'b1;
    foreach (first_in[g]) begin
      first_in[g] = 1'b1;
    end
    load_q.delete();
    s.started      = 1'b1;
    s.base_shifts  = shifts[0];
    s.base_windows = pulse_log.size();
    s.base_seq     = seq_log.size();
    s.base_incomplete = incomplete_periods;
  endfunction

  // Until group 15 shifts, the divider of a period is bounded from above by
  // the number of groups that shift in its first cycle, ceil(16 / d). The
  // bound never prices a period above its true cost.
  static function int unsigned divider_bound(int unsigned first_groups);
    case (first_groups)
      4:       return 5;
      3:       return 7;
      2:       return 15;
      default: return 16;
    endcase
  endfunction

  // The session's observations are kept with it when its request falls, so
  // a record read late is checked against its own session
  function void finish_session();
    close_cut_window();
    if (cur_sess == null) begin
      return;
    end
    cur_sess.ended          = 1'b1;
    if (cur_sess.is_memory()) begin
      close_memory_session(cur_sess);
    end
    cur_sess.end_shifts     = shifts[0];
    cur_sess.end_windows    = pulse_log.size();
    cur_sess.end_incomplete = incomplete_periods;
    cur_sess.seen_loads     = load_q;
    load_q.delete();
    cur_sess = null;
  endfunction

  // Port counts of a memory session, up to now
  function void close_memory_session(lhs_session s);
    s.mem_en_cycles = mem_en_cycles - s.mem_en_cycles;
    s.mem_ops_seen  = steps.ops - s.base_mem_ops;
    s.rep_end       = (collar != null) ? int'(collar.rep_q.size()) : 0;
  endfunction

  // Scan enable is low when a session ends, and after an abort or an engine
  // reset no shift period follows to close a window that was running. Such a
  // window is closed here, so that its pulses stay with its own session and
  // are not counted as the first window of the next one.
  function void close_cut_window();
    if (!in_window) begin
      return;
    end
    in_window = 1'b0;
    if (pulse_seq.len() != 0) begin
      pulse_log.push_back(pulse_seq);
      tail_log.push_back(int'(cycle - last_pulse));
    end
    pulse_seq = "";
  endfunction

  // A period is complete once group 15 has shifted. Its divider is group
  // 15's offset plus one, and every group must sit at floor(g x d / 16).
  function void close_period();
    int unsigned d;
    if (!in_period) begin
      return;
    end
    in_period = 1'b0;
    if (period_off[15] < 0) begin
      incomplete_periods++;
      return;
    end
    d = period_off[15] + 1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (period_off[g] != int'((g * d) / 16)) begin
        tb_error($sformatf("PAR-9.2: partition %0d group %0d at offset %0d in a divider-%0d period",
                           part, g, period_off[g], d));
        break;
      end
    end
    if (d < DIV_MIN || d > DIV_MAX) begin
      tb_error($sformatf("PAR-9.2: partition %0d shift period of divider %0d", part, d));
    end
    // Raises may be taken before the first shift (PAR-19, PAR-21), so the
    // first period is not checked against divider 16.
    if (first_period) begin
      first_period = 1'b0;
    end else if (period_start == prev_end && d != prev_div && d != prev_div - 1 && d != DIV_MAX) begin
      tb_error($sformatf("TOK-22: partition %0d divider went from %0d to %0d in back-to-back periods",
                         part, prev_div, d));
    end
    if (d < target_div) begin
      tb_error($sformatf("TOK-22: partition %0d shifts at divider %0d below its target %0d", part, d,
                         target_div));
    end
    prev_div     = d;
    prev_end     = period_start + d;
    shift_period = d;
    periods++;
  endfunction

  // ---------------------------------------------------------------------------
  // Pause landings
  // ---------------------------------------------------------------------------

  // Shift periods of the session before the one starting now, the flush
  // excluded. Negative inside the flush.
  function int session_periods();
    int n = int'(shifts[0] - cur_sess.base_shifts);
    if (cur_sess.flush) begin
      n -= int'(cur_sess.chain_len) + 4;
    end
    return n;
  endfunction

  // Books a pause at the boundary before period m of the pattern loads
  function void book_shift_pause(int m);
    int l = int'(cur_sess.chain_len);
    int p = int'(cur_sess.pattern_count);
    last_pause_kind   = PAUSE_SHIFT;
    last_pause_window = pulse_log.size();
    if (m <= 0) begin
      pause_flush++;
    end else if (m <= l) begin
      pause_first_load++;
    end else if (m <= p * l) begin
      pause_overlap++;
    end else begin
      pause_final_unload++;
    end
  endfunction

  // Called at a new period of group 0, after the previous one is closed.
  // Periods of one load follow without a gap, and the first load after the
  // flush starts 3 cycles late (PAR-12, PAR-15).
  function void note_shift_gap();
    int m;
    int want;
    if (cur_sess == null || !shifting_run || !session_shifted()) begin
      return;
    end
    m    = session_periods();
    want = int'(shift_period) + ((cur_sess.flush && m == 0) ? 3 : 0);
    if (int'(cycle - last_shift_cycle) > want) begin
      book_shift_pause(m);
    end
  endfunction

  function bit session_shifted();
    return shifts[0] != cur_sess.base_shifts;
  endfunction

  // A window starts the cycle after the last period of a load ends
  // (PAR-14). After the final unload the engine may hold scan enable while
  // it waits for its last comparisons, which is no pause.
  function void note_load_end();
    int m;
    if (cur_sess == null || !shifting_run || !session_shifted()) begin
      return;
    end
    m = session_periods();
    if (m > int'(cur_sess.pattern_count) * int'(cur_sess.chain_len)) begin
      return;
    end
    if (int'(cycle - last_shift_cycle) > int'(shift_period)) begin
      book_shift_pause(m);
    end
  endfunction

  // A window is stretched before its first pulse, between its pairs or
  // after its last pulse. Within a pair nothing may stretch, which the
  // scoreboard checks.
  function void note_window(string seen, int unsigned tail);
    string letters;
    int    gaps[$];
    int    k;
    int    stretched;
    if (cur_sess == null) begin
      return;
    end

    // Only the tail of a LOS window may stretch
    if (cur_sess.is_los()) begin
      if (int'(tail) > int'(cur_sess.dead_after) + 5) begin
        pause_window_tail++;
        last_pause_kind   = PAUSE_WINDOW_TAIL;
        last_pause_window = pulse_log.size() - 1;
      end
      return;
    end
    lhs_ref_model::capture_pulses(cur_sess.order, letters, gaps);
    k         = 0;
    stretched = 0;
    for (int i = 0; i < letters.len() && k < seen.len(); i++) begin
      int v = 0;
      k++;
      while (k < seen.len() && seen.substr(k, k) != ",") begin
        v = v * 10 + (seen.getc(k) - "0");
        k++;
      end
      k++;
      if (gaps[i] < 0 && v > int'(cur_sess.dead_before)) begin
        pause_before_launch++;
        last_pause_kind = PAUSE_BEFORE_LAUNCH;
        stretched++;
      end else if (gaps[i] == 0 && v > 1) begin
        pause_between_pairs++;
        last_pause_kind = PAUSE_BETWEEN_PAIRS;
        stretched++;
      end
    end
    if (stretched == 0 && int'(tail) > int'(cur_sess.dead_after) + 5) begin
      pause_window_tail++;
      last_pause_kind = PAUSE_WINDOW_TAIL;
      stretched++;
    end
    if (stretched != 0) begin
      last_pause_window = pulse_log.size() - 1;
    end
  endfunction

  // Edges of the sequencing outputs, as sampled
  function void sequencer_edges();
    bit req   = vif.quiesce_req === 1'b1;
    bit ack   = vif.quiesce_ack === 1'b1;
    bit clamp = vif.clamp === 1'b1;
    bit rst   = vif.part_reset === 1'b1;
    if (vif.por_n !== 1'b1) begin
      // The power-on reset drops the request at once (PAR-9), which ends a
      // release sequence under way
      if (cur != null && prev_req && cur.reset_rise != 0) begin
        cur.req_fall = cycle;
        cur.por_cut  = 1'b1;
        seq_log.push_back(cur);
        cur = null;
        finish_session();
      end
      prev_req   = 1'b0;
      prev_clamp = 1'b0;
      prev_reset = 1'b0;
      running    = 1'b0;
      return;
    end
    if (req && !prev_req) begin
      cur          = new();
      cur.req_rise = cycle;
      running      = 1'b1;
      sessions_seen++;
      start_session();
    end
    if (cur != null) begin
      if (req && ack && cur.ack_seen == 0) begin
        cur.ack_seen = cycle;
      end
      if (clamp && !prev_clamp) begin
        cur.clamp_rise = cycle;
      end
      if (vif.scan_en === 1'b1 && cur.first_scan == 0) begin
        cur.first_scan = cycle;
      end
      if (rst && !prev_reset) begin
        cur.reset_rise = cycle;
      end
      if (!rst && prev_reset) begin
        cur.reset_fall = cycle;
      end
      if (!clamp && prev_clamp) begin
        cur.clamp_fall = cycle;
      end
      if (!req && prev_req) begin
        cur.req_fall = cycle;
        seq_log.push_back(cur);
        cur = null;
        finish_session();
      end
    end
    if (rst || !req) begin
      running = 1'b0;
    end
    prev_req   = req;
    prev_clamp = clamp;
    prev_reset = rst;
  endfunction

endclass

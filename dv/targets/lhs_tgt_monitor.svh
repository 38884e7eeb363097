// =============================================================================
// lhs_tgt_monitor.svh
// Shift rates and active cost seen at the partition ports
// =============================================================================

// ===========================================================================
// One shift period
// ===========================================================================

class lhs_tgt_period;
  time         t_start;
  time         t_end;
  int unsigned div;
  bit          exact;
  int unsigned cost;
  bit          first;
  int          idle;
  bit          mem;
endclass

// ===========================================================================
// Rate monitor of one partition
// ===========================================================================

// The divider of a period is exact once group 15 has shifted (its offset is
// d - 1). Until then the period is priced from the number of groups shifting
// in its first cycle, so users that need exact costs look at least 16 cycles
// back.
class lhs_tgt_rate_mon;

  virtual lhs_part_if vif;
  lhs_env             env;
  int unsigned        part;
  time                clk_period;
  longint unsigned    cycle;
  bit                 keep_all;

  lhs_tgt_period      periods[$];
  lhs_tgt_period      cur;
  longint unsigned    cur_start_cycle;
  int unsigned        last_div;

  // Session state at the ports
  bit                 in_session;
  bit                 shifted;
  bit                 captured;
  time                t_req;
  time                t_first_shift;
  time                t_first_capture;
  int unsigned        sessions;
  int unsigned        sess_factor;
  int unsigned        sess_factor_load;
  time                t_start_log[$];
  time                t_end_log[$];

  // LOS: a launch period shows nothing at the ports before its launch
  // edge, and a pause in it looks the same. From the end of a period, or a
  // load start, the time is open until the next shift, and the users of
  // cost_at() wait for it to close.
  bit                 gap_open;
  time                gap_t;
  longint unsigned    gap_cycle;
  int unsigned        launches;
  int unsigned        launch_restarts;
  time                keep_from;

  // Memory steps. A step's period is open from its first operation, priced
  // at the divider of the step before it (divider 16 for the first), and is
  // priced at the divider that its operation rate allows once the next step
  // starts or a long gap ends it.
  virtual lhs_tb_mem_if mvif;
  lhs_mem_steps       msteps;
  lhs_tgt_period      mem_open;
  longint unsigned    last_mem_op;

  function new(lhs_env env, int unsigned part);
    this.env        = env;
    this.part       = part;
    this.vif        = env.parts[part].vif;
    this.clk_period = 1700;
    this.last_div   = DIV_MAX;
    this.mvif       = env.parts[part].mvif;
    this.msteps     = new();
  endfunction

  function int unsigned mem_price(int unsigned div);
    return lhs_ref_model::mem_cost(env.mbase[part], div);
  endfunction

  // A memory session is active while its last operation is recent
  function bit mem_active();
    return msteps.ops != 0 && cycle - last_mem_op < 40;
  endfunction

  function void memory_step();
    bit op;
    if (mvif == null) begin
      return;
    end
    op = mvif.mem_en_o === 1'b1 && (mvif.mem_we_o === 1'b1 || mvif.mem_re_o === 1'b1);
    if (op) begin
      last_mem_op = cycle;
    end
    if (msteps.sample(op, cycle) && mem_open != null) begin
      mem_open.div   = msteps.div_lo;
      mem_open.exact = 1'b1;
      mem_open.cost  = mem_price(msteps.div_lo);
      mem_open.t_end = mem_open.t_start + msteps.step_len * clk_period;
      mem_open       = null;
    end

    // A new burst
    if (op && msteps.burst_ops == 1) begin
      lhs_tgt_period p = new();
      p.t_start = $time;
      p.div     = (msteps.have_step && !msteps.step_ended) ? msteps.div_lo : DIV_MAX;
      p.cost    = mem_price(p.div);
      p.t_end   = p.t_start + 24 * clk_period;
      p.mem     = 1'b1;
      p.first   = !msteps.have_step;
      mem_open  = p;
      periods.push_back(p);
      prune();
    end

    // Operations on every cycle run at divider 4
    if (op && msteps.burst_ops > MARCH_OPS_MAX && mem_open != null) begin
      mem_open.div   = DIV_MIN;
      mem_open.cost  = mem_price(DIV_MIN);
      mem_open.t_end = $time + 24 * clk_period;
    end
  endfunction

  static function int unsigned fastest_div(int unsigned groups);
    case (groups)
      0, 1:    return 16;
      2:       return 8;
      3:       return 6;
      default: return 4;
    endcase
  endfunction

  static function int unsigned first_groups(int unsigned div);
    return (16 + div - 1) / div;
  endfunction

  function int unsigned price(int unsigned div);
    int unsigned f = captured ? sess_factor : sess_factor_load;
    return lhs_tgt_price(env.base[part], f, div);
  endfunction

  task run();
    time t_prev = 0;
    forever begin
      @(posedge vif.clk_i);
      if (t_prev != 0 && $time - t_prev < clk_period) begin
        clk_period = $time - t_prev;
      end
      t_prev = $time;
      cycle++;
      step();
    end
  endtask

  function void step();
    bit scan_en = vif.scan_en === 1'b1;
    bit any     = scan_en && (|vif.shift_en) === 1'b1;
    bit capture = vif.capture_full === 1'b1 || vif.capture_half === 1'b1;

    // Session start at the quiesce request
    if (vif.quiesce_req === 1'b1 && !in_session) begin
      in_session      = 1'b1;
      shifted         = 1'b0;
      captured        = 1'b0;
      t_req           = $time;
      t_first_shift   = 0;
      t_first_capture = 0;
      t_start_log.push_back($time);
      sessions++;
    end else if (vif.quiesce_req !== 1'b1 && in_session) begin
      in_session = 1'b0;
      t_end_log.push_back($time);
    end

    // The partition model takes the session at the request edge, so its
    // mode and launch kind are read at the first shift
    if (any && !shifted) begin
      lhs_session s = env.parts[part].cur_sess;
      sess_factor      = env.factor[TOGGLE_PLAIN];
      sess_factor_load = env.factor[TOGGLE_PLAIN];
      if (s != null) begin
        sess_factor      = env.factor_of(s.launch, s.mode);
        sess_factor_load = env.load_factor(s.launch, s.mode);
      end
    end

    // LOS launch edge, or the open time before a shift
    if (los_session()) begin
      if (any && (&vif.shift_en) === 1'b1) begin
        launch_edge();
        gap_open = 1'b0;
        memory_step();
        return;
      end
      if (any || !scan_en) begin
        gap_open = 1'b0;
      end else if (!gap_open && (cur == null || $time >= cur.t_end)) begin
        gap_open  = 1'b1;
        gap_t     = $time;
        gap_cycle = cycle;
      end
    end else begin
      gap_open = 1'b0;
    end

    // Period start
    if (any && vif.shift_en[0] === 1'b1) begin
      lhs_tgt_period p = new();
      int unsigned   k = $countones(vif.shift_en);
      p.t_start      = $time;
      p.div          = (first_groups(last_div) == k) ? last_div : fastest_div(k);
      p.exact        = 1'b0;
      p.first        = !shifted;
      p.idle         = (cur == null) ? 0 : int'(cycle - cur_start_cycle) - int'(cur.div);
      p.cost         = price(p.div);
      p.t_end        = p.t_start + p.div * clk_period;
      cur             = p;
      cur_start_cycle = cycle;
      periods.push_back(p);
      prune();
      if (!shifted) begin
        shifted       = 1'b1;
        t_first_shift = $time;
      end
    end

    // Group 15 closes the period
    if (any && vif.shift_en[15] === 1'b1 && cur != null && !cur.exact) begin
      cur.div   = int'(cycle - cur_start_cycle) + 1;
      cur.exact = 1'b1;
      cur.cost  = price(cur.div);
      cur.t_end = cur.t_start + cur.div * clk_period;
      last_div  = cur.div;
    end

    if (capture && !captured && in_session) begin
      captured        = 1'b1;
      t_first_capture = $time;
    end
    memory_step();
  endfunction

  function bit los_session();
    lhs_session s = env.parts[part].cur_sess;
    return s != null && s.is_los() && vif.quiesce_req === 1'b1;
  endfunction

  // A launch period of n = d + dead_before cycles at the divider d of the
  // period before it is priced at d. A longer one was restarted by a rate
  // at its cycle k (PAR-34), at most d + dead_before - 2: a throttle or a
  // resume restarts it at divider 16, so its last 16 + dead_before cycles
  // are priced at 16 and its first k at d, with k taken at its largest, and
  // the cycles between are a pause. A shorter restart is priced whole at
  // the faster of its two dividers.
  function void launch_edge();
    int unsigned dead = env.parts[part].cur_sess.dead_before;
    int unsigned n;
    int unsigned d;
    time         t_end;
    launches++;
    if (!gap_open) begin
      gap_t     = $time;
      gap_cycle = cycle;
    end
    n     = int'(cycle - gap_cycle) + 1;
    t_end = $time + clk_period;
    if (n == last_div + dead) begin
      add_period(gap_t, t_end, last_div);
    end else if (n >= DIV_MAX + dead) begin
      int unsigned k = n - DIV_MAX - dead;
      if (k > last_div + dead - 2) begin
        k = last_div + dead - 2;
      end
      if (k > 0) begin
        add_period(gap_t, gap_t + k * clk_period, last_div);
      end
      add_period(t_end - (DIV_MAX + dead) * clk_period, t_end, DIV_MAX);
      last_div = DIV_MAX;
      launch_restarts++;
    end else begin
      d = (n > dead + DIV_MIN) ? n - dead : DIV_MIN;
      add_period(gap_t, t_end, (d < last_div) ? d : last_div);
      last_div = d;
      launch_restarts++;
    end
    cur = null;
    if (!shifted) begin
      shifted       = 1'b1;
      t_first_shift = $time;
    end
  endfunction

  function void add_period(time t_start, time t_end, int unsigned div);
    lhs_tgt_period p = new();
    p.t_start = t_start;
    p.t_end   = t_end;
    p.div     = div;
    p.exact   = 1'b1;
    p.cost    = price(div);
    periods.push_back(p);
    prune();
  endfunction

  // The last 24 periods are kept, and every period that ends at or after
  // keep_from, which a user that waits for open launch periods sets
  function void prune();
    while (!keep_all && periods.size() > 24 && (keep_from == 0 || periods[0].t_end < keep_from)) begin
      void'(periods.pop_front());
    end
  endfunction

  // Cost of the period running at time t, 0 between periods
  function int unsigned cost_at(time t);
    for (int i = periods.size() - 1; i >= 0; i--) begin
      if (periods[i].t_start <= t) begin
        return (t < periods[i].t_end) ? periods[i].cost : 0;
      end
    end
    return 0;
  endfunction

  function int unsigned div_at(time t);
    for (int i = periods.size() - 1; i >= 0; i--) begin
      if (periods[i].t_start <= t) begin
        return (t < periods[i].t_end) ? periods[i].div : 0;
      end
    end
    return 0;
  endfunction

endclass

// ===========================================================================
// Price of TOK-1, computed here from the rule
// ===========================================================================

function automatic int unsigned lhs_tgt_price(int unsigned base, int unsigned factor, int unsigned div);
  int unsigned rate = (256 + div - 1) / div;
  return (base * factor * rate + 127) / 128;
endfunction

// ===========================================================================
// All 24 monitors and the active cost
// ===========================================================================

class lhs_tgt_ports;

  lhs_env          env;
  lhs_tgt_rate_mon mons[NUM_PART];

  function new(lhs_env env);
    this.env = env;
    for (int p = 0; p < NUM_PART; p++) begin
      mons[p] = new(env, p);
    end
  endfunction

  task start();
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int q = p;
      fork
        mons[q].run();
      join_none
    end
  endtask

  // Latest time up to t that is settled at every partition, before the
  // start of any open launch period
  function time settled(time t);
    foreach (mons[p]) begin
      if (mons[p].gap_open && mons[p].gap_t <= t) begin
        t = mons[p].gap_t - 1;
      end
    end
    return t;
  endfunction

  function void keep_from(time t);
    foreach (mons[p]) begin
      mons[p].keep_from = t;
    end
  endfunction

  function int unsigned active_cost(time t);
    int unsigned total = 0;
    foreach (mons[p]) begin
      total += mons[p].cost_at(t);
    end
    return total;
  endfunction

  // Largest rise of the cost at the ports within any span of window_ps,
  // from the periods kept by every monitor. A partition keeps the price of
  // its last period through a gap of up to hold_cycles partition cycles
  // (a capture window or a short stall, where its rate stands without a
  // grant), and costs nothing after a longer gap.
  function int unsigned worst_rise(time window_ps, int unsigned hold_cycles, output time t_low,
                                   output time t_high);
    time         ev_t[$];
    int unsigned ev_p[$];
    int          ev_c[$];
    int unsigned level[NUM_PART];
    int unsigned total;
    time         pt[$];
    int unsigned pc[$];
    int          win[$];
    int          j;
    int unsigned worst;
    int          order[$];

    // Level changes of every partition
    foreach (mons[p]) begin
      lhs_tgt_rate_mon m = mons[p];
      foreach (m.periods[i]) begin
        lhs_tgt_period pr = m.periods[i];
        time           t_drop = pr.t_start + (pr.div + hold_cycles) * m.clk_period;
        ev_t.push_back(pr.t_start);
        ev_p.push_back(p);
        ev_c.push_back(int'(pr.cost));
        if (i + 1 >= m.periods.size() || m.periods[i + 1].t_start > t_drop) begin
          ev_t.push_back(t_drop);
          ev_p.push_back(p);
          ev_c.push_back(0);
        end
      end
    end
    foreach (ev_t[i]) begin
      order.push_back(i);
    end
    order.sort() with (ev_t[item]);

    // Total from each change on
    total = 0;
    foreach (level[p]) begin
      level[p] = 0;
    end
    foreach (order[k]) begin
      int i = order[k];
      total = total - level[ev_p[i]] + int'(ev_c[i]);
      level[ev_p[i]] = ev_c[i];
      if (k + 1 < order.size() && ev_t[order[k + 1]] == ev_t[i]) begin
        continue;
      end
      pt.push_back(ev_t[i]);
      pc.push_back(total);
    end

    // Lowest total of the span before each change: the total in force at
    // its start, and every change inside it
    worst  = 0;
    t_low  = 0;
    t_high = 0;
    j      = -1;
    foreach (pt[k]) begin
      int unsigned low;
      time         t_low_k;
      while (j + 1 < k && pt[j + 1] + window_ps <= pt[k]) begin
        j++;
      end
      while (win.size() != 0 && pc[win[$]] >= pc[k]) begin
        void'(win.pop_back());
      end
      win.push_back(k);
      while (pt[win[0]] + window_ps <= pt[k]) begin
        void'(win.pop_front());
      end
      low     = pc[win[0]];
      t_low_k = pt[win[0]];
      if (j >= 0 && pc[j] < low) begin
        low     = pc[j];
        t_low_k = pt[k] - window_ps;
      end else if (j < 0) begin
        low     = 0;
        t_low_k = pt[k] - window_ps;
      end
      if (pc[k] - low > worst) begin
        worst  = pc[k] - low;
        t_low  = t_low_k;
        t_high = pt[k];
      end
    end
    return worst;
  endfunction

endclass

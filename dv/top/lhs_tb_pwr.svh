// =============================================================================
// lhs_tb_pwr.svh
// Power controller model, RAS sink and ramp monitor
// =============================================================================

// ===========================================================================
// Power controller
// ===========================================================================

class lhs_pwr_event;
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] prev_level;
  time                t_req;
  time                t_ack;
  bit                 done;
endclass

class lhs_pwr_model;

  virtual lhs_pwr_if  vif;
  logic [LEVEL_W-1:0] level_acked;
  logic [LEVEL_W-1:0] level_req;
  bit                 in_request;
  bit                 started;
  lhs_pwr_event       history[$];
  int unsigned        ack_timeout_cycles;
  int unsigned        resets_held;

  function new(virtual lhs_pwr_if vif);
    this.vif                = vif;
    this.ack_timeout_cycles = 400000;
  endfunction

  function void idle();
    vif.req   <= 1'b0;
    vif.level <= '0;
  endfunction

  // One four-phase request. Returns once the acknowledge has fallen again.
  // Inputs change at a falling edge of clk_i, so every change is sampled at
  // a well-defined central edge.
  task request(input logic [LEVEL_W-1:0] level);
    lhs_pwr_event ev = new();
    int unsigned  n;
    while (vif.ack !== 1'b0) begin
      @(posedge vif.clk_i);
    end
    @(negedge vif.clk_c_i);
    vif.level <= level;
    @(posedge vif.clk_i);
    @(negedge vif.clk_c_i);
    vif.req       <= 1'b1;
    in_request    = 1'b1;
    level_req     = level;
    ev.level      = level;
    ev.prev_level = level_acked;
    ev.t_req      = $time;
    history.push_back(ev);

    // The request drops only while the acknowledge is high. A central reset
    // takes the acknowledge low under a held request (RST-1), and the request
    // then stays up until the acknowledge rises again.
    n = 0;
    forever begin
      while (vif.ack !== 1'b1 && n <= ack_timeout_cycles) begin
        @(posedge vif.clk_i);
        n++;
      end
      if (vif.ack !== 1'b1) begin
        tb_error($sformatf("power controller: no acknowledge for level %0d", level));
        break;
      end
      ev.t_ack    = $time;
      ev.done     = 1'b1;
      level_acked = level;
      started     = 1'b1;
      @(posedge vif.clk_i);
      @(negedge vif.clk_c_i);
      if (vif.ack === 1'b1) begin
        break;
      end
      resets_held++;
    end
    vif.req <= 1'b0;
    n = 0;
    while (vif.ack !== 1'b0) begin
      @(posedge vif.clk_i);
      n++;
      if (n > 1000) begin
        tb_error("power controller: acknowledge never fell");
        break;
      end
    end
    in_request = 1'b0;
  endtask

endclass

// ===========================================================================
// RAS sink
// ===========================================================================

class lhs_ras_item;
  lhs_ras_t data;
  time      t;
endclass

class lhs_ras_sink;

  virtual lhs_ras_if vif;
  int unsigned       ready_pct;
  lhs_ras_item       reports[$];

  function new(virtual lhs_ras_if vif);
    this.vif       = vif;
    this.ready_pct = 50;
  endfunction

  task run();
    vif.ready <= 1'b0;
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni && vif.valid && vif.ready) begin
        lhs_ras_item r = new();
        r.data = vif.data;
        r.t    = $time;
        reports.push_back(r);
      end
      vif.ready <= tb_chance(ready_pct);
    end
  endtask

  function int count(ras_event_e ev, logic [PART_W-1:0] part, status_e status);
    int n = 0;
    foreach (reports[i]) begin
      if (reports[i].data.event_code == ev && reports[i].data.part == part
          && reports[i].data.status == status) begin
        n++;
      end
    end
    return n;
  endfunction

endclass

// ===========================================================================
// Ramp monitor
// ===========================================================================

typedef class lhs_env;

// Shift periods of one partition at its ports. A period's divider is known
// when group 15 shifts (offset d - 1), so a period is recorded then.
class lhs_ramp_part;

  // A gap between periods up to this many partition cycles is a capture
  // window or a short stall, in which the session keeps its rate without a
  // new grant. A longer gap is a pause, and the return needs a grant.
  localparam int unsigned HOLD_CYCLES = 48;

  virtual lhs_part_if vif;
  lhs_env             env;
  int unsigned        part;
  time                clk_period;
  longint unsigned    cycle;
  time                keep_ps;

  // Closed periods, oldest first. A memory step has mode MEM_MODE and a
  // range of dividers, div being the slowest and div_hi the fastest that
  // its length allows. div_hi is also taken from the steps on either side,
  // because a rate change lengthens one step.
  localparam int      MEM_MODE = -2;

  time                t_start[$];
  time                t_hold[$];
  int unsigned        div[$];
  int unsigned        div_hi[$];
  int                 mode[$];
  launch_e            launch[$];
  bit                 loaded[$];
  lhs_mem_steps       msteps;
  int unsigned        last_raw_hi;

  // Session and open period
  bit                 in_session;
  bit                 shifted;
  bit                 captured;
  int                 sess_mode;
  launch_e            sess_launch;
  bit                 open;
  time                open_t;
  longint unsigned    open_cycle;
  time                t_prev = 0;

  function new(lhs_env env, virtual lhs_part_if vif, int unsigned part, time keep_ps);
    this.env        = env;
    this.vif        = vif;
    this.part       = part;
    this.keep_ps    = keep_ps;
    this.clk_period = 1700;
    this.sess_mode  = -1;
    this.msteps     = new();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      clock_rise();
    end
  endtask

  function void clock_rise();
    if (t_prev != 0 && $time - t_prev < clk_period) begin
      clk_period = $time - t_prev;
    end
    t_prev = $time;
    cycle++;
    step();
  endfunction

  function void step();
    bit scan_en = vif.scan_en === 1'b1;
    bit any     = scan_en && (|vif.shift_en) === 1'b1;

    // Session from the quiesce request, mode read at its first shift
    if (vif.quiesce_req === 1'b1 && !in_session) begin
      in_session = 1'b1;
      shifted    = 1'b0;
      captured   = 1'b0;
    end else if (vif.quiesce_req !== 1'b1) begin
      in_session = 1'b0;
    end
    if (any && !shifted) begin
      shifted   = 1'b1;
      sess_mode = (env.parts[part].cur_sess != null) ? int'(env.parts[part].cur_sess.mode) : -1;
      sess_launch = (env.parts[part].cur_sess != null && env.parts[part].cur_sess.is_los()) ? LAUNCH_LOS
                                                                                            : LAUNCH_LOC;
    end

    // A LOS launch edge shifts every group at once. It ends a launch period
    // that runs at the divider of the period before it, whose hold covers it.
    if (any && (&vif.shift_en) === 1'b1) begin
      open = 1'b0;
    end else if (any && vif.shift_en[0] === 1'b1) begin
      open       = 1'b1;
      open_t     = $time;
      open_cycle = cycle;
    end
    if (any && vif.shift_en[15] === 1'b1 && open) begin
      int unsigned d = int'(cycle - open_cycle) + 1;
      open = 1'b0;
      add_period(open_t, open_t + (d + HOLD_CYCLES) * clk_period,
                 (d < DIV_MIN) ? DIV_MIN : (d > DIV_MAX) ? DIV_MAX : d, 0, sess_mode, captured);
    end
    memory_steps();
    if (!scan_en || vif.rst_n !== 1'b1) begin
      open = 1'b0;
    end

    if ((vif.capture_full === 1'b1 || vif.capture_half === 1'b1) && in_session) begin
      captured = 1'b1;
    end
  endfunction

  function void add_period(time ts, time th, int unsigned d, int unsigned d_hi, int m, bit l);
    t_start.push_back(ts);
    t_hold.push_back(th);
    div.push_back(d);
    div_hi.push_back((d_hi == 0) ? d : d_hi);
    mode.push_back(m);
    launch.push_back(sess_launch);
    loaded.push_back(l);
    while (t_start.size() > 1 && t_start[1] + keep_ps < $time) begin
      void'(t_start.pop_front());
      void'(t_hold.pop_front());
      void'(div.pop_front());
      void'(div_hi.pop_front());
      void'(mode.pop_front());
      void'(launch.pop_front());
      void'(loaded.pop_front());
    end
  endfunction

  // Memory steps, recorded when the next one starts or a long gap ends them
  function void memory_steps();
    virtual lhs_tb_mem_if mv = env.parts[part].mvif;
    bit                   op;
    int unsigned          hi;
    int                   k;
    if (mv == null) begin
      return;
    end
    op = mv.mem_en_o === 1'b1 && (mv.mem_we_o === 1'b1 || mv.mem_re_o === 1'b1);
    if (!msteps.sample(op, cycle)) begin
      return;
    end
    hi = msteps.div_hi;
    k  = t_start.size() - 1;
    if (k >= 0 && mode[k] == MEM_MODE && t_hold[k] >= msteps.step_t) begin
      if (msteps.div_hi < div_hi[k]) begin
        div_hi[k] = msteps.div_hi;
      end
      if (last_raw_hi < hi) begin
        hi = last_raw_hi;
      end
    end
    last_raw_hi = msteps.div_hi;
    add_period(msteps.step_t,
               msteps.step_t + (msteps.step_len + (msteps.step_ended ? 0 : HOLD_CYCLES)) * clk_period,
               msteps.div_lo, hi, MEM_MODE, 1'b1);
  endfunction

  // Price of the rate at time t (TOK-1), with at least the LOC plain factor
  // until the first capture (TOK-2). Tables are read when priced, so a commit
  // reprices every period at once.
  function int unsigned cost_at(time t, bit highest = 1'b0);
    // A burst of several steps runs at divider 4 and is recorded only when it
    // closes, which can be later than the lag of the check, so it counts from
    // its first operation while it is still open
    if (msteps.burst_ops > MARCH_OPS_MAX && msteps.burst_t <= t) begin
      return lhs_ref_model::mem_cost(env.mbase[part], DIV_MIN);
    end
    for (int i = t_start.size() - 1; i >= 0; i--) begin
      if (t_start[i] <= t) begin
        int unsigned f;
        if (t >= t_hold[i] || (mode[i] < 0 && mode[i] != MEM_MODE)) begin
          return 0;
        end
        if (mode[i] == MEM_MODE) begin
          return lhs_ref_model::mem_cost(env.mbase[part], highest ? div_hi[i] : div[i]);
        end
        f = loaded[i] ? env.factor_of(launch[i], toggle_mode_e'(mode[i]))
                      : env.load_factor(launch[i], toggle_mode_e'(mode[i]));
        return lhs_ref_model::cost(env.base[part], f, div[i]);
      end
    end
    return 0;
  endfunction

endclass

// Cost at the partition ports that the ramp limits, summed over all
// partitions
class lhs_ramp_monitor;

  lhs_ramp_part parts[NUM_PART];

  function new(lhs_env env, virtual lhs_part_if vifs[NUM_PART], time keep_ps);
    for (int p = 0; p < NUM_PART; p++) begin
      parts[p] = new(env, vifs[p], p, keep_ps);
    end
  endfunction

  task start();
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int q = p;
      fork
        parts[q].run();
      join_none
    end
  endtask

  function int unsigned cost_at(time t);
    int unsigned total = 0;
    foreach (parts[p]) begin
      total += parts[p].cost_at(t);
    end
    return total;
  endfunction

  // The same with every memory step at the fastest divider it may have run at
  function int unsigned cost_hi_at(time t);
    int unsigned total = 0;
    foreach (parts[p]) begin
      total += parts[p].cost_at(t, 1'b1);
    end
    return total;
  endfunction

endclass

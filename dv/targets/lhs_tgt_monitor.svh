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

  function new(lhs_env env, int unsigned part);
    this.env        = env;
    this.part       = part;
    this.vif        = env.parts[part].vif;
    this.clk_period = 1700;
    this.last_div   = DIV_MAX;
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
    // mode is read at the first shift
    if (any && !shifted) begin
      lhs_session s = env.parts[part].cur_sess;
      sess_factor      = env.factor[TOGGLE_PLAIN];
      sess_factor_load = env.factor[TOGGLE_PLAIN];
      if (s != null) begin
        sess_factor      = env.factor[s.mode];
        sess_factor_load = (env.factor[s.mode] > env.factor[TOGGLE_PLAIN]) ? env.factor[s.mode]
                                                                           : env.factor[TOGGLE_PLAIN];
      end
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
      if (!keep_all && periods.size() > 24) begin
        void'(periods.pop_front());
      end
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

  function int unsigned active_cost(time t);
    int unsigned total = 0;
    foreach (mons[p]) begin
      total += mons[p].cost_at(t);
    end
    return total;
  endfunction

endclass

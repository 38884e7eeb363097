// =============================================================================
// lhs_mem_collar.svh
// Partition memory collar: port driver, checks and rate records
// =============================================================================

// API
//   new(vif, name)          one collar per partition port
//   add_memory(model)       by model.id, up to 16; memory(id), clear()
//   run()                   forever, in the partition clock domain
//   set_divider(d)          divider believed in force; starts new rate runs
//   runs[$]                 rate runs: one memory, one divider, no repair write
//   op_q[$]                 every operation, when record_ops is set
//   rep_q[$]                every repair write (kind MOP_REPAIR)
//   loads[id][$]            every word loaded into a repair register, power-on
//                           clears included; last_load(), ops_after()
//   clears[$]               every power-on reset; cleared()
//   errors, last_error      port rule violations, reported by tb_error unless
//                           report is clear
//   options                 check_ready, ack_slack, check_single_rep, record_ops

// ===========================================================================
// Port events
// ===========================================================================

typedef enum logic [1:0] {
  MOP_READ   = 2'd0,
  MOP_WRITE  = 2'd1,
  MOP_REPAIR = 2'd2
} lhs_mem_op_kind_e;

// data: write data, data returned by a read, or the repair word. A trace of
// the reference model gives a read its expected data in data, and fills the
// fields below data, which the collar leaves 0.
typedef struct packed {
  logic [63:0]               cycle;
  lhs_mem_op_kind_e          kind;
  logic [MEM_IDX_W-1:0]      id;
  logic [MEM_ADDR_W-1:0]     addr;
  logic [63:0]               data;
  logic [MEM_IDX_W-1:0]      index;
  logic [MARCH_IDX_W-1:0]    element;
  background_e               background;
  logic                      verify;
  logic                      step_first;
  logic                      pass_first;
} lhs_mem_op_t;

// One word taken by a memory's repair register. A power-on reset clears
// every register and is kept as a load of 0 with por set. rep_index is the
// position of the write in rep_q, or for a clear the size of rep_q then, and
// ops counts the operations on the memory before the load.
typedef struct {
  longint unsigned cycle;
  time             t;
  lhs_repair_t     word;
  bit              por;
  int unsigned     rep_index;
  int unsigned     ops;
} lhs_mem_load_t;

// ===========================================================================
// Rate run: operations of one memory under one divider
// ===========================================================================

class lhs_mem_run;

  int unsigned     id;
  int unsigned     divider;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int unsigned     ops;
  int unsigned     steps;

  // Steps are bursts of operations on consecutive cycles. A gap between two
  // steps shorter than ceil(n x d / 4) - n is counted in short_gaps, and
  // long_gaps counts gaps longer than that.
  int unsigned     step_ops;
  int unsigned     short_gaps;
  int unsigned     long_gaps;
  int              min_slack = 1 << 30;

  static function int unsigned owed_idle(int unsigned ops, int unsigned divider);
    return (ops * divider + 3) / 4 - ops;
  endfunction

  function longint unsigned span();
    return last_cycle - first_cycle + 1;
  endfunction

  // Operations per cycle from the first to the last operation
  function real rate();
    return (ops == 0) ? 0.0 : real'(ops) / real'(span());
  endfunction

  // MBS-14 over the whole run, with the idle cycles that the last step owes
  function bit within_bound();
    longint unsigned cycles = span() + owed_idle(step_ops, divider);
    return longint'(ops) * divider <= 4 * cycles;
  endfunction

  function string describe();
    return $sformatf("memory %0d divider %0d: %0d operations in %0d steps over cycles %0d..%0d (%0.4f per cycle), %0d short gaps",
                     id, divider, ops, steps, first_cycle, last_cycle, rate(), short_gaps);
  endfunction

endclass

// ===========================================================================
// Collar
// ===========================================================================

class lhs_mem_collar;

  // A repair write under way at an engine reset ends by this edge of it
  localparam int unsigned REP_RESET_EDGES = 4;

  virtual lhs_tb_mem_if vif;
  string                name;
  lhs_mem_model         mems[int unsigned];

  // Options
  bit                   checking         = 1'b1;
  bit                   check_ready      = 1'b1;
  bit                   check_single_rep = 1'b1;
  bit                   record_ops       = 1'b0;
  bit                   report           = 1'b1;
  int unsigned          ack_slack        = 3;

  // Observation
  longint unsigned      cycle;
  int unsigned          errors;
  string                last_error;
  int unsigned          ops;
  int unsigned          op_count[int unsigned];
  int unsigned          rep_writes;
  lhs_mem_op_t          op_q[$];
  lhs_mem_op_t          rep_q[$];
  lhs_mem_load_t        loads[int unsigned][$];
  lhs_mem_load_t        clears[$];
  lhs_mem_run           runs[$];
  int unsigned          divider = DIV_MAX;

  protected lhs_mem_run      open_run;
  protected logic [63:0]     read_pipe[longint unsigned];
  protected int unsigned     ack_low;
  protected bit              prev_rep_we;
  protected bit              have_id;
  protected int unsigned     owner_id;
  protected bit              id_wandered;
  protected logic [52:0]     rep_at_negedge;
  protected bit              negedge_seen;
  protected bit              en_at_start;
  protected int unsigned     reset_edges;
  protected bit              rep_window;
  protected int unsigned     window_writes;

  function new(virtual lhs_tb_mem_if vif, string name = "collar");
    this.vif  = vif;
    this.name = name;
  endfunction

  // -------------------------------------------------------------------------
  // Memories
  // -------------------------------------------------------------------------

  function void add_memory(lhs_mem_model model);
    if (model.id >= MEM_MAX) begin
      $fatal(1, "%s: memory id %0d out of range", name, model.id);
    end
    mems[model.id] = model;
  endfunction

  function lhs_mem_model memory(int unsigned id);
    return mems.exists(id) ? mems[id] : null;
  endfunction

  function void clear();
    mems.delete();
  endfunction

  // -------------------------------------------------------------------------
  // Rate bookkeeping
  // -------------------------------------------------------------------------

  function void set_divider(int unsigned value);
    divider = value;
    close_run();
  endfunction

  function void close_run();
    open_run = null;
  endfunction

  protected function void note_operation(int unsigned id);
    int unsigned gap;
    int unsigned need;
    if (open_run == null || open_run.id != id) begin
      open_run             = new();
      open_run.id          = id;
      open_run.divider     = divider;
      open_run.first_cycle = cycle;
      open_run.last_cycle  = cycle;
      runs.push_back(open_run);
    end
    if (open_run.ops != 0 && cycle == open_run.last_cycle + 1) begin
      open_run.step_ops++;
    end else begin
      if (open_run.ops != 0) begin
        gap  = cycle - open_run.last_cycle - 1;
        need = lhs_mem_run::owed_idle(open_run.step_ops, open_run.divider);
        if (gap < need) open_run.short_gaps++;
        if (gap > need) open_run.long_gaps++;
        if (int'(gap) - int'(need) < open_run.min_slack) open_run.min_slack = int'(gap) - int'(need);
      end
      open_run.steps++;
      open_run.step_ops = 1;
    end
    open_run.ops++;
    open_run.last_cycle = cycle;
  endfunction

  // -------------------------------------------------------------------------
  // Errors
  // -------------------------------------------------------------------------

  protected function void fail(string text);
    errors++;
    last_error = text;
    if (report) lhs_tb_log_pkg::tb_error($sformatf("%s cycle %0d: %s", name, cycle, text));
  endfunction

  // -------------------------------------------------------------------------
  // Clocked behaviour
  // -------------------------------------------------------------------------

  // A testbench that owns the partition clock may call the edge functions
  // itself in place of run(), which saves three waiting threads per collar
  task run();
    start();
    fork
      forever begin
        @(negedge vif.clk_i);
        clock_fall();
      end
      forever begin
        @(posedge vif.clk_i);
        #1;
        clock_settled();
      end
    join_none
    forever begin
      @(posedge vif.clk_i);
      clock_rise();
    end
  endtask

  function void start();
    vif.mem_rdata_i <= lhs_tb_log_pkg::tb_rand64();
  endfunction

  function void clock_rise();
    cycle++;
    step();
  endfunction

  function void clock_fall();
    rep_at_negedge = {vif.rep_we_o, vif.rep_id_o, vif.rep_data_o};
    negedge_seen   = 1'b1;
  endfunction

  // 1 ps after the rising edge
  function void clock_settled();
    en_at_start = vif.mem_en_o === 1'b1;
  endfunction

  protected function void step();
    bit                    por;
    bit                    en;
    bit                    we;
    bit                    re;
    bit                    rep_we;
    logic [MEM_IDX_W-1:0]  id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [63:0]           wdata;
    logic [MEM_IDX_W-1:0]  rep_id;
    lhs_repair_t           rep_word;
    bit                    ready;
    bit                    engine_reset;
    bit                    port_output;
    bit                    rep_output;
    lhs_mem_model          mem;
    lhs_mem_op_t           op;
    string                 why;

    por = vif.part_por_ni !== 1'b0;
    if (!por) begin
      foreach (mems[i]) mems[i].reset_repair();
      note_clear();
      read_pipe.delete();
      have_id     = 1'b0;
      prev_rep_we = 1'b0;
    end

    // Edges into an engine reset, the first ending the cycle of its assertion
    engine_reset = vif.part_rst_ni === 1'b0;
    if (!engine_reset) begin
      reset_edges = 0;
    end else if (reset_edges <= REP_RESET_EDGES) begin
      reset_edges++;
    end
    rep_window = engine_reset && reset_edges <= REP_RESET_EDGES;
    if (reset_edges == 1) begin
      window_writes = 0;
    end

    // Sequencer view, with the synchronizer delay on a falling acknowledge
    ack_low = (vif.quiesce_ack_i === 1'b1) ? 0 : ack_low + 1;
    ready   = vif.quiesce_req_o === 1'b1 && vif.clamp_o === 1'b1 && vif.part_reset_o !== 1'b1
              && ack_low <= ack_slack;

    if ($time == 0 || !checking) begin
      drive_read_data();
      return;
    end

    if (por && $isunknown({vif.mem_en_o, vif.mem_id_o, vif.mem_addr_o, vif.mem_we_o, vif.mem_re_o,
                           vif.mem_wdata_o, vif.rep_we_o, vif.rep_id_o, vif.rep_data_o})) begin
      fail("unknown value on a memory or repair output");
      drive_read_data();
      return;
    end
    en       = vif.mem_en_o === 1'b1;
    we       = vif.mem_we_o === 1'b1;
    re       = vif.mem_re_o === 1'b1;
    id       = vif.mem_id_o;
    addr     = vif.mem_addr_o;
    wdata    = vif.mem_wdata_o;
    rep_we   = vif.rep_we_o === 1'b1;
    rep_id   = vif.rep_id_o;
    rep_word = vif.rep_data_o;
    port_output = en || we || re || id != 0 || addr != 0 || wdata != 0;
    rep_output  = rep_we || rep_id != 0 || rep_word != 0;

    // MBS-4, with the repair outputs left to finish a write after an engine
    // reset (PAR-8a)
    if (check_ready && (port_output || (rep_output && !rep_window)) && !ready) begin
      fail($sformatf("MBS-4: memory port active while the partition is not ready (req %b ack %b clamp %b reset %b)",
                     vif.quiesce_req_o, vif.quiesce_ack_i, vif.clamp_o, vif.part_reset_o));
    end

    // MBS-1 and MBS-3: quiet outputs
    if (!en && (we || re || id != 0 || addr != 0 || wdata != 0)) begin
      fail("MBS-1: memory output high while mem_en_o is low");
    end
    if (we && re) fail("MBS-1: mem_we_o and mem_re_o together");
    if (!we && !re && (addr != 0 || wdata != 0)) begin
      fail($sformatf("MBS-1: address %0h or write data %0h without an operation", addr, wdata));
    end
    if (re && wdata != 0) fail("MBS-1: write data during a read");
    if (!rep_we && (rep_id != 0 || rep_word != 0)) begin
      fail("MBS-3: repair id or data not 0 without rep_we_o");
    end
    if (negedge_seen && rep_at_negedge != {rep_we, rep_id, 48'(rep_word)}) begin
      fail("MBS-3: repair outputs changed within a cycle (torn repair write)");
    end

    // Repair write. An engine reset drops mem_en_o at once, but a repair write
    // under way is still made, once, up to the fourth edge of the reset
    // (PAR-8a). It may come with mem_en_o low in a cycle that began after
    // the assertion, or in the cycle of the assertion if mem_en_o was high
    // when that cycle began.
    if (rep_we) begin
      if (!en && !(rep_window && (reset_edges > 1 || en_at_start))) begin
        fail((engine_reset && !rep_window) ? "PAR-8a: repair write from the fourth edge of an engine reset on"
                                           : "MBS-3: repair write while mem_en_o is low");
      end
      if (rep_window) begin
        if (window_writes != 0) fail("PAR-8a: a second repair write after an engine reset");
        window_writes++;
      end
      if (we || re) fail("MBS-3: repair write in a cycle with an operation");
      if (check_single_rep && prev_rep_we) fail("MBS-3: rep_we_o high in two consecutive cycles");
      mem = memory(rep_id);
      if (mem == null) begin
        fail($sformatf("repair write to memory %0d, which the partition does not have", rep_id));
      end else begin
        if (!mem.repair_legal(rep_word, why)) fail($sformatf("repair write to memory %0d: %s", rep_id, why));
        mem.load_repair(rep_word);
      end
      note_load(rep_id, rep_word, 1'b0);
      note_activity(rep_id);
      op      = '0;
      op.cycle = cycle;
      op.kind = MOP_REPAIR;
      op.id   = rep_id;
      op.data = 64'(rep_word);
      rep_q.push_back(op);
      rep_writes++;
      close_run();
    end
    prev_rep_we = rep_we;

    // Operation
    if (we || re) begin
      mem = memory(id);
      note_activity(id);
      if (mem == null) begin
        fail($sformatf("operation on memory %0d, which the partition does not have", id));
      end else if (addr >= mem.words) begin
        fail($sformatf("operation at address %0h outside memory %0d of %0d words", addr, id, mem.words));
      end else begin
        op      = '0;
        op.cycle = cycle;
        op.id   = id;
        op.addr = addr;
        if (we) begin
          if ((wdata & ~mem.width_mask) != 0) begin
            fail($sformatf("MBS-1: write data %0h above the width %0d of memory %0d", wdata,
                           mem.width, id));
          end
          mem.write(addr, wdata);
          op.kind = MOP_WRITE;
          op.data = wdata;
        end else begin
          op.kind = MOP_READ;
          op.data = mem.read(addr);
          if (read_pipe.exists(cycle + mem.latency - 1)) begin
            fail("two reads return data in one cycle");
          end
          // Bits above the width carry noise, which MBS-2 lets the engine ignore
          read_pipe[cycle+mem.latency-1] = op.data | (lhs_tb_log_pkg::tb_rand64() & ~mem.width_mask);
        end
        ops++;
        if (!op_count.exists(id)) op_count[id] = 0;
        op_count[id]++;
        note_operation(id);
        if (record_ops) op_q.push_back(op);
      end
    end else if (en && have_id && id != owner_id) begin
      id_wandered = 1'b1;
    end

    // A memory's span ends when mem_en_o falls
    if (!en) begin
      have_id     = 1'b0;
      id_wandered = 1'b0;
    end

    drive_read_data();
  endfunction

  // MBS-1: mem_id_o stays on a memory from its first to its last activity
  protected function void note_activity(int unsigned id);
    if (have_id && id == owner_id && id_wandered) begin
      fail($sformatf("MBS-1: mem_id_o left memory %0d between two of its operations", id));
    end
    if (!have_id || id != owner_id) close_run();
    have_id     = 1'b1;
    owner_id    = id;
    id_wandered = 1'b0;
  endfunction

  // Read data for the cycle that this edge starts, noise otherwise
  protected function void drive_read_data();
    if (read_pipe.exists(cycle)) begin
      vif.mem_rdata_i <= read_pipe[cycle];
      read_pipe.delete(cycle);
    end else begin
      vif.mem_rdata_i <= lhs_tb_log_pkg::tb_rand64();
    end
  endfunction

  // -------------------------------------------------------------------------
  // Repair register history
  // -------------------------------------------------------------------------

  protected function void note_load(int unsigned id, lhs_repair_t word, bit clear);
    lhs_mem_load_t load;
    load.cycle     = cycle;
    load.t         = $time;
    load.word      = word;
    load.por       = clear;
    load.rep_index = rep_q.size();
    load.ops       = op_count.exists(id) ? op_count[id] : 0;
    loads[id].push_back(load);
  endfunction

  // A held power-on reset is kept once, at its first edge
  protected function void note_clear();
    if (clears.size() != 0 && clears[$].rep_index == rep_q.size() && clears[$].cycle + 1 >= cycle) begin
      clears[$].cycle = cycle;
      return;
    end
    for (int id = 0; id < MEM_MAX; id++) begin
      note_load(id, '0, 1'b1);
    end
    clears.push_back(loads[0][$]);
  endfunction

  // Position in loads[id] of the word held once rep_q entries first to
  // stop - 1 were written, or -1 when none of them was to this memory. A
  // clear counts when it came after entry first.
  function int last_load(int unsigned id, int unsigned first, int unsigned stop);
    int found = -1;
    if (!loads.exists(id)) return -1;
    for (int k = loads[id].size() - 1; k >= 0; k--) begin
      if (loads[id][k].rep_index < first) break;
      if (loads[id][k].por) begin
        if (found < 0 && loads[id][k].rep_index > first && loads[id][k].rep_index < stop) found = k;
      end else if (loads[id][k].rep_index < stop) begin
        return (found < 0) ? k : found;
      end
    end
    return -1;
  endfunction

  // A power-on reset from rep_q entry first to entry stop, at or after t
  function bit cleared(int unsigned first, int unsigned stop, time t);
    foreach (clears[k]) begin
      if (clears[k].rep_index >= first && clears[k].rep_index <= stop && clears[k].t >= t) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Operations on the memory from load k of loads[id] to its next load
  function int unsigned ops_after(int unsigned id, int k);
    int unsigned next;
    if (!loads.exists(id) || k < 0 || k >= loads[id].size()) return 0;
    next = (k + 1 < loads[id].size()) ? loads[id][k+1].ops : (op_count.exists(id) ? op_count[id] : 0);
    return next - loads[id][k].ops;
  endfunction

  // -------------------------------------------------------------------------
  // Summaries
  // -------------------------------------------------------------------------

  function void repairs_of(int unsigned id, output lhs_repair_t words[$]);
    words.delete();
    foreach (rep_q[i]) begin
      if (rep_q[i].id == id) words.push_back(rep_q[i].data[REPAIR_W-1:0]);
    end
  endfunction

  function string describe_runs();
    string text = "";
    foreach (runs[i]) text = {text, runs[i].describe(), "\n"};
    return text;
  endfunction

endclass

// =============================================================================
// tb_lhs_mbist.sv
// Memory BIST unit against the reference model
// =============================================================================

`timescale 1ns / 1ps

`include "lhs_tb_clock.svh"

module tb_lhs_mbist;

  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
  import lhs_mbist_tb_pkg::*;

  localparam int unsigned RATE_POINT_MAX = 13;
  localparam int unsigned WATCHDOG       = 20000;
  localparam int unsigned RESULT_WORDS   = 4;
  localparam int unsigned DBG_W          = 48;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  logic    clk;
  realtime half = 0.833;

  `LHS_TB_CLOCK(clk, half)

  logic rst_n = 1'b0;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  lhs_mbist_cfg_t        cfg;
  logic                  load;
  logic                  entry_valid;
  logic [63:0]           entry_data;
  logic                  run;
  logic                  stop;
  logic                  done;
  logic [MEM_COUNT_W-1:0] results;
  rate_t                 rate_req;
  logic                  rate_wait;
  rate_t                 rate_now;
  logic                  apply;
  logic                  ram_req;
  logic                  ram_we;
  logic [SEED_ADDR_W-1:0] ram_addr;
  logic [63:0]           ram_wdata;
  logic [63:0]           ram_rdata;
  logic                  mem_en;
  logic [MEM_IDX_W-1:0]  mem_id;
  logic [MEM_ADDR_W-1:0] mem_addr;
  logic                  mem_we;
  logic                  mem_re;
  logic [MEM_DATA_W-1:0] mem_wdata;
  logic [MEM_DATA_W-1:0] mem_rdata;
  logic                  rep_we;
  logic [MEM_IDX_W-1:0]  rep_id;
  logic [REPAIR_W-1:0]   rep_data;
  logic                  rep_new;
  logic                  rep_verified;
  logic                  rep_msg_valid;
  logic [63:0]           rep_msg;
  logic                  rep_msg_ready;
  logic                  rep_msg_freed;
  logic                  rep_busy;
  logic                  credit;
  logic [7:0]            credit_count;
  logic                  res_valid;
  logic [63:0]           res_data;
  logic                  res_ready;
  logic                  res_pending;
  logic [DBG_W-1:0]      dbg;

  lhs_mbist u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .load_i          (load),
      .entry_wr_valid_i(entry_valid),
      .entry_wr_data_i (entry_data),
      .run_i           (run),
      .stop_i          (stop),
      .done_o          (done),
      .results_o       (results),
      .rate_i          (rate_req),
      .rate_wait_i     (rate_wait),
      .rate_o          (rate_now),
      .apply_o         (apply),
      .ram_req_o       (ram_req),
      .ram_we_o        (ram_we),
      .ram_addr_o      (ram_addr),
      .ram_wdata_o     (ram_wdata),
      .ram_rdata_i     (ram_rdata),
      .mem_en_o        (mem_en),
      .mem_id_o        (mem_id),
      .mem_addr_o      (mem_addr),
      .mem_we_o        (mem_we),
      .mem_re_o        (mem_re),
      .mem_wdata_o     (mem_wdata),
      .mem_rdata_i     (mem_rdata),
      .rep_we_o        (rep_we),
      .rep_id_o        (rep_id),
      .rep_data_o      (rep_data),
      .rep_new_o       (rep_new),
      .rep_verified_o  (rep_verified),
      .rep_msg_valid_o (rep_msg_valid),
      .rep_msg_o       (rep_msg),
      .rep_msg_ready_i (rep_msg_ready),
      .rep_msg_freed_i (rep_msg_freed),
      .rep_busy_i      (rep_busy),
      .credit_i        (credit),
      .credit_count_i  (credit_count),
      .res_valid_o     (res_valid),
      .res_data_o      (res_data),
      .res_ready_i     (res_ready),
      .res_pending_o   (res_pending),
      .dbg_o           (dbg)
  );

  // ===========================================================================
  // Repair port
  // ===========================================================================

  // The engine's port holds a word for three edges before it writes it, and
  // the unit must not go on until the port is idle again
  int unsigned port_wait = 0;

  always_ff @(posedge clk) begin
    if (rep_we) begin
      port_wait <= 4;
    end else if (port_wait != 0) begin
      port_wait <= port_wait - 1;
    end
  end

  assign rep_busy = (port_wait != 0);

  // ===========================================================================
  // Collar
  // ===========================================================================

  // The unit has no sequencer. The port counts as open in a cycle when run_i
  // was high and stop_i low at the edge that starts it (MBS-26).
  logic port_open = 1'b0;

  lhs_tb_mem_if mem_if (.clk_i(clk));

  assign mem_if.mem_en_o      = mem_en;
  assign mem_if.mem_id_o      = mem_id;
  assign mem_if.mem_addr_o    = mem_addr;
  assign mem_if.mem_we_o      = mem_we;
  assign mem_if.mem_re_o      = mem_re;
  assign mem_if.mem_wdata_o   = mem_wdata;
  assign mem_if.rep_we_o      = rep_we;
  assign mem_if.rep_id_o      = rep_id;
  assign mem_if.rep_data_o    = rep_data;
  assign mem_if.quiesce_req_o = 1'b1;
  assign mem_if.quiesce_ack_i = port_open;
  assign mem_if.clamp_o       = 1'b1;
  assign mem_if.part_reset_o  = 1'b0;
  assign mem_if.part_por_ni   = 1'b1;
  assign mem_if.part_rst_ni   = rst_n;
  assign mem_rdata            = mem_if.mem_rdata_i;

  lhs_mem_collar collar;

  // ===========================================================================
  // Seed memory, one cycle read latency
  // ===========================================================================

  logic [63:0] seed_ram[SEED_DEPTH];
  bit          trace_ram;

  initial begin
    foreach (seed_ram[i]) seed_ram[i] = {$urandom, $urandom};
    ram_rdata = '0;
    forever begin
      @(posedge clk);
      if (ram_req === 1'b1 && ram_we === 1'b1) begin
        seed_ram[ram_addr] <= ram_wdata;
        if (trace_ram) tb_info($sformatf("seed memory write %0d: %016h", ram_addr, ram_wdata));
      end
      if (trace_ram && entry_valid === 1'b1) tb_info($sformatf("entry word %016h", entry_data));
      if (ram_req === 1'b1 && ram_we !== 1'b1) ram_rdata <= seed_ram[ram_addr];
      else ram_rdata <= tb_rand64();
    end
  end

  // ===========================================================================
  // Session under test
  // ===========================================================================

  lhs_mem_desc     desc;
  lhs_mbist_ref    reference;
  logic [63:0]     entry_words[$];
  lhs_mem_op_t     events[$];
  int unsigned     event_pos;
  repair_msg_t     messages[$];
  int unsigned     message_pos;
  logic [63:0]     result_words[$];
  int unsigned     result_pos;
  lhs_repair_t     prior_of[MEM_MAX];
  int unsigned     memory_end[MEM_MAX];
  bit              verified_seen[MEM_MAX];
  int unsigned     verified_pulses;

  // Fails of each memory's first pass up to each event, -1 outside it
  int              fails_upto[$];
  int unsigned     debug_pauses;
  int unsigned     debug_fail_counts;
  int unsigned     debug_fails_max;

  // Accepted REPAIR messages waiting for their repair write
  repair_msg_t     accepted[$];
  longint unsigned accepted_at[$];

  // Session state
  bit              active;
  bit              stopped;
  bit              run_seen;
  bit              done_seen;
  int unsigned     credit_model;
  int unsigned     results_taken;
  int unsigned     memories_done;
  bit              entries_checked;
  longint unsigned last_progress;

  // Responder settings
  int unsigned     res_ready_pct  = 70;
  int unsigned     msg_ready_pct  = 60;
  int unsigned     freed_long_pct = 10;
  bit              credit_slot    = 1'b1;
  int unsigned     credit_delay   = 20;
  int unsigned     credit_wait    = 1;
  longint unsigned credit_due[$];
  int unsigned     credit_due_count[$];

  // Checks that need a fixed rate
  bit              exact_idle     = 1'b1;
  bit              traffic_running;

  // ===========================================================================
  // Monitor
  // ===========================================================================

  longint unsigned cycle;
  bit              seen_reset_release;

  // Previous cycle
  bit              apply_q;
  bit              wait_q;
  rate_t           rate_req_q;
  rate_t           rate_now_q;
  bit              run_q;
  bit              load_q;
  bit              done_q;
  logic [MEM_COUNT_W-1:0] results_q;
  bit              res_valid_q;
  bit              res_ready_q;
  logic [63:0]     res_data_q;
  bit              msg_valid_q;
  bit              msg_ready_q;
  logic [63:0]     msg_q;
  bit              freed_q;
  bit              rate_known;

  // Rate arrival and steps
  longint unsigned wait_since;
  bit              have_op;
  longint unsigned last_op_cycle;
  int unsigned     step_ops;
  rate_t           step_rate;
  bit              window_rate;
  bit              window_pause;
  int unsigned     paused_for;
  lhs_mem_op_t     last_event;
  bit              divider_pending;
  int unsigned     divider_next;
  int unsigned     apply_waits;
  int unsigned     max_apply_wait;
  int unsigned     pauses_taken;
  int unsigned     new_words;
  longint unsigned longest_freed;

  function automatic void check(bit ok, string text);
    tb_check(ok, $sformatf("cycle %0d: %s", cycle, text));
  endfunction

  function automatic void reset_monitor();
    apply_q        = 1'b0;
    wait_q         = 1'b0;
    run_q          = 1'b0;
    load_q         = 1'b0;
    done_q         = 1'b0;
    results_q      = '0;
    res_valid_q    = 1'b0;
    res_ready_q    = 1'b0;
    msg_valid_q    = 1'b0;
    msg_ready_q    = 1'b0;
    freed_q        = 1'b1;
    have_op        = 1'b0;
    window_rate    = 1'b0;
    window_pause   = 1'b0;
    paused_for     = 0;
    rate_known     = 1'b0;
  endfunction

  // Everything sampled at one edge belongs to the cycle that the edge ends
  task automatic monitor();
    forever begin
      @(posedge clk);
      cycle++;
      observe();
    end
  endtask

  function automatic void observe();
    bit op;

    if (rst_n !== 1'b1) begin
      if (seen_reset_release) begin
        check({mem_en, mem_we, mem_re, mem_id, mem_addr, mem_wdata, rep_we, rep_id, rep_data} == '0,
              "memory and repair outputs are 0 in reset");
        check(res_valid == 1'b0 && rep_msg_valid == 1'b0, "no message or result valid in reset");
      end
      reset_monitor();
      return;
    end
    seen_reset_release = 1'b1;
    op = mem_we === 1'b1 || mem_re === 1'b1;

    // Rate in force (MBS-26)
    if (rate_known && rate_now != rate_now_q) begin
      check(apply_q && wait_q && rate_now == rate_req_q,
            $sformatf("rate_o changed to %p without an apply of it", rate_now));
    end
    if (rate_known && apply_q && wait_q) begin
      check(rate_now == rate_req_q, $sformatf("rate_o %p after an apply of %p", rate_now, rate_req_q));
    end
    if (!rate_known) begin
      check(rate_now == rate_t'{pause: 1'b1, div: DIV_W'(DIV_MAX)},
            $sformatf("rate_o %p after reset, expected a pause at divider 16", rate_now));
    end
    if (run !== 1'b1) check(apply === 1'b1, "apply_o low while run_i is low");

    // Rate arrival and its apply (MBS-15)
    if (rate_wait && !wait_q) wait_since = cycle;
    if (rate_wait && apply) begin
      apply_waits++;
      if (run && run_seen && !done && !stopped) begin
        if (cycle - wait_since > max_apply_wait) max_apply_wait = cycle - wait_since;
        check(cycle - wait_since <= RATE_POINT_MAX,
              $sformatf("MBS-15: rate taken %0d cycles after its arrival", cycle - wait_since));
      end
      if (rate_req != rate_now) begin
        divider_pending = 1'b1;
        divider_next    = rate_req.div;
        if (rate_req.pause) pauses_taken++;
      end
    end

    // Pause (MBS-16)
    if (op && rate_now.pause) check(1'b0, "MBS-16: operation while paused");
    if (rate_now.pause && run && run_q && run_seen && !done && !stopped) begin
      check(mem_en === 1'b1, "MBS-16: mem_en_o low during a pause");
      paused_for++;
    end else begin
      paused_for = 0;
    end

    // Port events against the model's trace
    if (rep_we !== 1'b1) check(rep_new !== 1'b1, "rep_new_o without a repair write");
    if (rep_we === 1'b1) take_repair_write();
    if (rep_verified === 1'b1) take_verified();
    if (op) take_operation();
    if (rate_wait || (apply && rate_wait && rate_req != rate_now)) window_rate = 1'b1;
    if (rate_now.pause) window_pause = 1'b1;

    take_messages();
    take_results();
    take_status();
    take_ram();
    take_debug();

    if (op || rep_we || (res_valid && res_ready) || (rep_msg_valid && rep_msg_ready)) begin
      last_progress = cycle;
    end

    apply_q     = apply;
    wait_q      = rate_wait;
    rate_req_q  = rate_req;
    rate_now_q  = rate_now;
    rate_known  = 1'b1;
    run_q       = run;
    load_q      = load;
    done_q      = done;
    results_q   = results;
    res_valid_q = res_valid;
    res_ready_q = res_ready;
    res_data_q  = res_data;
    msg_valid_q = rep_msg_valid;
    msg_ready_q = rep_msg_ready;
    msg_q       = rep_msg;
    freed_q     = rep_msg_freed;
  endfunction

  // ---------------------------------------------------------------------------
  // Operations and repair writes
  // ---------------------------------------------------------------------------

  function automatic void take_operation();
    lhs_mem_op_t want;
    int unsigned gap;
    int unsigned need;

    if (!active || event_pos >= events.size()) begin
      check(1'b0, $sformatf("operation at %0h beyond the model's trace", mem_addr));
      return;
    end
    want = events[event_pos];
    advance();
    if (want.kind == MOP_REPAIR) begin
      check(1'b0, $sformatf("operation at %0h where the model writes repair %012h of memory %0d",
                            mem_addr, want.data[REPAIR_W-1:0], want.index));
      return;
    end
    check(mem_id == want.id && mem_addr == want.addr && mem_we == (want.kind == MOP_WRITE)
          && (mem_re == 1'b0 || want.kind == MOP_READ),
          $sformatf("operation %s %0d:%0h, model %s %0d:%0h (memory %0d element %0d background %0d%s)",
                    mem_we ? "write" : "read", mem_id, mem_addr, want.kind.name(), want.id,
                    want.addr, want.index, want.element, want.background,
                    want.verify ? ", verify" : ""));
    if (want.kind == MOP_WRITE) begin
      check(mem_wdata == want.data, $sformatf("write data %0h at %0h, model %0h", mem_wdata,
                                              mem_addr, want.data));
    end

    // Steps issue back to back and are never split (11.8, MBS-16)
    if (!want.step_first) begin
      check(have_op && cycle == last_op_cycle + 1,
            $sformatf("step at %0h split: operation %0d cycles after the last", want.addr,
                      cycle - last_op_cycle));
    end else if (have_op && !want.pass_first) begin
      gap  = cycle - last_op_cycle - 1;
      need = lhs_mem_run::owed_idle(step_ops, step_rate.div);
      if (!window_rate && !window_pause && exact_idle) begin
        check(gap == need, $sformatf("%0d idle cycles after a step of %0d at divider %0d, expected %0d",
                                     gap, step_ops, step_rate.div, need));
      end else if (!window_pause && rate_now.div >= step_rate.div) begin
        check(gap >= need, $sformatf("%0d idle cycles after a step of %0d at divider %0d, at least %0d owed",
                                     gap, step_ops, step_rate.div, need));
      end
    end
    if (want.step_first) begin
      step_ops  = 1;
      step_rate = rate_now;
    end else begin
      step_ops++;
    end
    have_op       = 1'b1;
    last_op_cycle = cycle;
    last_event    = want;
    window_rate   = 1'b0;
    window_pause  = 1'b0;
  endfunction

  function automatic void take_repair_write();
    lhs_mem_op_t want;
    if (!active || event_pos >= events.size()) begin
      check(1'b0, "repair write beyond the model's trace");
      return;
    end
    want = events[event_pos];
    advance();
    if (!entries_checked) begin
      entries_checked = 1'b1;
      check(entry_region_ok(), "MBS-26: seed memory holds the entries from MEM_ENTRY_BASE");
    end
    check(want.kind == MOP_REPAIR && rep_id == want.id && rep_data == want.data[REPAIR_W-1:0],
          $sformatf("repair write %0d:%012h, model %s %0d:%012h (memory %0d)", rep_id, rep_data,
                    want.kind.name(), want.id, want.data[REPAIR_W-1:0], want.index));

    check(rep_new == (rep_data != prior_of[want.index]),
          $sformatf("rep_new_o %0d with repair %012h of memory %0d, PRIOR %012h", rep_new, rep_data,
                    want.index, prior_of[want.index]));

    // MBS-19: a word other than PRIOR goes up as REPAIR before its load
    if (want.kind == MOP_REPAIR && rep_data != prior_of[want.index]) begin
      if (accepted.size() == 0) begin
        check(1'b0, $sformatf("MBS-19: repair %012h of memory %0d loaded before its REPAIR message",
                              rep_data, want.index));
      end else begin
        check(accepted[0].index == want.index && accepted[0].word == rep_data
              && accepted_at[0] < cycle,
              $sformatf("MBS-19: repair %012h of memory %0d loaded after REPAIR %0d:%012h",
                        rep_data, want.index, accepted[0].index, accepted[0].word));

        // The write request was made while the message's entry was freed
        check(freed_q, $sformatf("MBS-19: repair %012h of memory %0d loaded before its REPAIR was read",
                                 rep_data, want.index));
        new_words++;
        if (cycle - accepted_at[0] > longest_freed) longest_freed = cycle - accepted_at[0];
        void'(accepted.pop_front());
        void'(accepted_at.pop_front());
      end
    end
    have_op      = 1'b0;
    last_event   = want;
    window_rate  = 1'b0;
    window_pause = 1'b0;
  endfunction

  // The verify pass of the last memory whose operations have all issued ended
  // with no fail, so the model must call that memory REPAIRED
  function automatic void take_verified();
    int unsigned m;
    if (!active || memories_done == 0) begin
      check(1'b0, "rep_verified_o before any memory has finished its operations");
      return;
    end
    m = memories_done - 1;
    check(event_pos == memory_end[m] && last_event.verify,
          $sformatf("rep_verified_o for memory %0d away from the end of its verify pass", m));
    check(reference.result[m].record.outcome == MEM_REPAIRED,
          $sformatf("rep_verified_o for memory %0d, which the model calls %s", m,
                    reference.result[m].record.outcome.name()));
    check(!verified_seen[m], $sformatf("rep_verified_o twice for memory %0d", m));
    verified_seen[m] = 1'b1;
    verified_pulses++;
  endfunction

  // Next trace event, counting the memories whose events are all seen
  function automatic void advance();
    event_pos++;
    while (memories_done < desc.count && memory_end[memories_done] <= event_pos) memories_done++;
  endfunction

  // ---------------------------------------------------------------------------
  // REPAIR messages
  // ---------------------------------------------------------------------------

  function automatic void take_messages();
    repair_msg_t seen;
    if (msg_valid_q && !msg_ready_q) begin
      check(rep_msg_valid && rep_msg == msg_q, "REPAIR message changed or dropped before it was taken");
    end
    if (!(rep_msg_valid && rep_msg_ready)) return;
    seen = rep_msg;
    if (!active || message_pos >= messages.size()) begin
      check(1'b0, $sformatf("REPAIR %0d:%012h that the model does not send", seen.index, seen.word));
      return;
    end
    check(seen == messages[message_pos],
          $sformatf("REPAIR %0d:%012h, model %0d:%012h", seen.index, seen.word,
                    messages[message_pos].index, messages[message_pos].word));
    message_pos++;
    accepted.push_back(seen);
    accepted_at.push_back(cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Results and credits (MBS-18)
  // ---------------------------------------------------------------------------

  function automatic void take_results();
    bit fresh;
    if (res_valid_q && !res_ready_q) begin
      check(res_valid && res_data == res_data_q, "MEM_RESULT word changed or dropped before it was taken");
    end
    fresh = res_valid && !(res_valid_q && !res_ready_q);
    if (fresh && result_pos % RESULT_WORDS == 0) begin
      check(credit_model > 0, "MBS-18: memory result sent without a credit");
      if (credit_model > 0) credit_model--;
    end
    if (res_valid && res_ready) begin
      if (!active && !stopped && result_pos >= result_words.size()) begin
        check(1'b0, "MEM_RESULT word outside a session");
      end else if (result_pos >= result_words.size()) begin
        check(1'b0, $sformatf("MEM_RESULT word %0h beyond the model's results", res_data));
      end else begin
        check(res_data == result_words[result_pos],
              $sformatf("memory %0d result beat %0d: %016h, model %016h", result_pos / RESULT_WORDS,
                        result_pos % RESULT_WORDS, res_data, result_words[result_pos]));
      end
      result_pos++;
      if (result_pos % RESULT_WORDS == 0) begin
        results_taken++;
        if (credit_slot) begin
          credit_due.push_back(cycle + tb_range(credit_wait, credit_delay));
          credit_due_count.push_back(1);
        end
      end
    end
    if (credit === 1'b1) credit_model += credit_count;
  endfunction

  // ---------------------------------------------------------------------------
  // done_o, results_o, res_pending_o
  // ---------------------------------------------------------------------------

  function automatic void take_status();
    if (load) return;
    if (load_q) begin
      check(results == 0 && done == 1'b0, "load_i clears results_o and done_o");
      return;
    end
    check(results >= results_q, "results_o went down");
    if (active) check(results <= desc.count, "results_o above the memory count");
    if (done_q && !done) check(1'b0, "done_o fell before load_i");
    if (done && (mem_we || mem_re || rep_we)) check(1'b0, "port activity after done_o");
    if (done && !done_q && active && !stopped) begin
      done_seen = 1'b1;
      check(results == desc.count, $sformatf("done_o with %0d of %0d results", results, desc.count));
      check(event_pos == events.size(), $sformatf("done_o after %0d of %0d port events", event_pos,
                                                 events.size()));
      for (int unsigned i = 0; i < desc.count; i++) begin
        check(verified_seen[i] == (reference.result[i].record.outcome == MEM_REPAIRED),
              $sformatf("memory %0d ends %s with rep_verified_o %0sseen", i,
                        reference.result[i].record.outcome.name(), verified_seen[i] ? "" : "not "));
      end
    end
    if (active && results > results_taken + 1) check(res_pending, "res_pending_o low with results queued");
  endfunction

  // ---------------------------------------------------------------------------
  // Seed memory (MBS-26)
  // ---------------------------------------------------------------------------

  function automatic void take_ram();
    if (ram_req !== 1'b1 || ram_we !== 1'b1) return;
    check(ram_addr < MEM_ENTRY_BASE + MDESC_ENTRY_WORDS * MEM_MAX
          || (ram_addr >= MEM_RESULT_BASE && ram_addr < MEM_RESULT_BASE + RESULT_WORDS * MEM_MAX),
          $sformatf("seed memory write at %0d outside the entry and result areas", ram_addr));
  endfunction

  // ---------------------------------------------------------------------------
  // Debug bits 223:176 (11.11)
  // ---------------------------------------------------------------------------

  function automatic void take_debug();
    lhs_mem_op_t upcoming;
    check(dbg[DBG_W-1:DBG_W-3] == 0, "debug bits 223:221 not 0");
    if (!active) return;
    if (done && done_q && !stopped && event_pos == events.size()) begin
      check(dbg[42:40] == 3'd6, $sformatf("debug phase %0d after done_o, expected 6", dbg[42:40]));
      check(dbg[44:43] == reference.result[desc.count-1].record.outcome,
            "debug outcome of the last memory");
    end

    // A pause inside a pass holds the memory and the pass
    if (paused_for >= 8 && have_op && event_pos < events.size()) begin
      upcoming = events[event_pos];
      if (upcoming.kind != MOP_REPAIR && !upcoming.pass_first) begin
        check(dbg[3:0] == last_event.index, $sformatf("debug memory index %0d in a pause, expected %0d",
                                                      dbg[3:0], last_event.index));
        check(dbg[42:40] == (last_event.verify ? 3'd4 : 3'd2),
              $sformatf("debug phase %0d in a pause of a %s pass", dbg[42:40],
                        last_event.verify ? "verify" : "first"));
        check(dbg[6:4] == last_event.element && dbg[23:8] == last_event.addr,
              $sformatf("debug element %0d and step address %0h in a pause, expected %0d and %0h", dbg[6:4],
                        dbg[23:8], last_event.element, last_event.addr));
        if (paused_for == 8) debug_pauses++;
        if (event_pos > 0 && fails_upto[event_pos-1] >= 0) begin
          if (paused_for == 8) begin
            debug_fail_counts++;
            if (fails_upto[event_pos-1] > int'(debug_fails_max)) debug_fails_max = fails_upto[event_pos-1];
          end
          check(dbg[39:24] == ((fails_upto[event_pos-1] > 65535) ? 16'hffff : 16'(fails_upto[event_pos-1])),
                $sformatf("debug fail count %0d in a pause of the first pass, expected %0d", dbg[39:24],
                          fails_upto[event_pos-1]));
        end
      end
    end
  endfunction

  // The collar runs a new rate run from the cycle after an apply
  initial begin
    forever begin
      @(negedge clk);
      if (divider_pending) begin
        collar.set_divider(divider_next);
        divider_pending = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Responders: REPAIR and result handshakes, credits
  // ===========================================================================

  // A taken REPAIR stays in the link until the central side reads it, which
  // is seen here as rep_msg_freed_i low from the take for a random time
  task automatic responder();
    int unsigned     stall_res = 0;
    int unsigned     stall_msg = 0;
    bit              freed_wait = 1'b0;
    longint unsigned freed_due;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        freed_wait = 1'b0;
        rep_msg_freed <= 1'b1;
      end else if (rep_msg_valid === 1'b1 && rep_msg_ready === 1'b1) begin
        freed_wait = 1'b1;
        freed_due  = cycle + (tb_chance(freed_long_pct) ? tb_range(100, 600) : tb_range(2, 30));
        rep_msg_freed <= 1'b0;
      end else if (freed_wait && cycle >= freed_due) begin
        freed_wait = 1'b0;
        rep_msg_freed <= 1'b1;
      end
      if (stall_res > 0) stall_res--;
      else if (tb_chance(1)) stall_res = tb_range(10, 200);
      if (stall_msg > 0) stall_msg--;
      else if (tb_chance(1)) stall_msg = tb_range(10, 200);
      res_ready     <= stall_res == 0 && tb_chance(res_ready_pct);
      rep_msg_ready <= stall_msg == 0 && tb_chance(msg_ready_pct);
      if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
        credit       <= 1'b1;
        credit_count <= 8'(credit_due_count[0]);
        void'(credit_due.pop_front());
        void'(credit_due_count.pop_front());
      end else begin
        // The count carries noise while credit_i is low
        credit       <= 1'b0;
        credit_count <= tb_chance(5) ? 8'($urandom) : '0;
      end
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  function automatic void idle_inputs();
    cfg           = '0;
    load          = 1'b0;
    entry_valid   = 1'b0;
    entry_data    = '0;
    run           = 1'b0;
    stop          = 1'b0;
    rate_req      = rate_t'{pause: 1'b1, div: DIV_W'(DIV_MAX)};
    rate_wait     = 1'b0;
    res_ready     = 1'b0;
    rep_msg_ready = 1'b0;
    rep_msg_freed = 1'b1;
    credit        = 1'b0;
    credit_count  = '0;
  endfunction

  // Requests a rate and waits until it is taken
  task automatic set_rate(bit pause, int unsigned div);
    @(posedge clk);
    rate_req  <= rate_t'{pause: pause, div: DIV_W'(div)};
    rate_wait <= 1'b1;
    do @(posedge clk); while (!(apply === 1'b1 && rate_wait === 1'b1) && rst_n === 1'b1);
    rate_wait <= 1'b0;
  endtask

  // Builds the expected port events, messages and results from the model
  task automatic prepare(lhs_mem_desc session_desc);
    desc      = session_desc;
    reference = new(desc);
    reference.keep_trace = 1'b1;
    reference.keep_fails = '1;
    for (int i = 0; i < int'(desc.count); i++) begin
      if (collar.memory(desc.entry[i].id) == null) begin
        $fatal(1, "no collar memory for id %0d", desc.entry[i].id);
      end
      reference.add_memory(collar.memory(desc.entry[i].id));
    end
    reference.run();
    check(reference.model_errors == 0, "reference model consistent with the repair search");

    events.delete();
    result_words.delete();
    foreach (reference.result[i]) begin
      foreach (reference.result[i].trace[t]) events.push_back(reference.result[i].trace[t]);
      memory_end[i] = events.size();
      for (int b = 0; b < RESULT_WORDS; b++) result_words.push_back(reference.result[i].beat(b));
      prior_of[i] = desc.entry[i].prior;
    end
    count_fails();
    messages = reference.messages;
    desc.entry_words(entry_words);
    event_pos        = 0;
    message_pos      = 0;
    result_pos       = 0;
    results_taken    = 0;
    memories_done    = 0;
    foreach (verified_seen[i]) verified_seen[i] = 1'b0;
    entries_checked  = 1'b0;
    accepted.delete();
    accepted_at.delete();
    credit_due.delete();
    credit_due_count.delete();
    credit_model     = 1;
    stopped          = 1'b0;
    run_seen         = 1'b0;
    done_seen        = 1'b0;
    last_progress    = cycle;
  endtask

  // The first pass of a memory runs between its PRIOR load and the next
  // repair write. Its fails are found by background, element, address and
  // operation, which name one read of the pass.
  function automatic void count_fails();
    fails_upto.delete();
    foreach (reference.result[i]) begin
      bit          failed[longint];
      int unsigned loads = 0;
      int unsigned count = 0;
      int unsigned op = 0;
      foreach (reference.result[i].fails[f]) begin
        lhs_mem_fail_t fail = reference.result[i].fails[f];
        failed[fail_key(fail.background, fail.element, fail.addr, fail.op)] = 1'b1;
      end
      foreach (reference.result[i].trace[t]) begin
        lhs_mem_op_t e = reference.result[i].trace[t];
        if (e.kind == MOP_REPAIR) begin
          loads++;
          fails_upto.push_back(-1);
          continue;
        end
        op = e.step_first ? 0 : op + 1;
        if (loads != 1 || e.verify) begin
          fails_upto.push_back(-1);
          continue;
        end
        if (e.kind == MOP_READ && failed.exists(fail_key(e.background, e.element, e.addr, op))) count++;
        fails_upto.push_back(count);
      end
    end
  endfunction

  function automatic longint fail_key(background_e background, int unsigned element, int unsigned addr,
                                      int unsigned op);
    return ((longint'(background) * 16 + element) * 65536 + addr) * 16 + op;
  endfunction

  // Loads the configuration: load_i, then the entry words with random gaps
  // Every input gets at most one assignment per edge, because Verilator lets
  // an earlier nonblocking write to a one-bit signal win over a later one
  task automatic load_session(int unsigned max_gap);
    int unsigned gap;
    @(posedge clk);
    cfg  <= desc.cfg();
    load <= 1'b1;
    @(posedge clk);
    load <= 1'b0;
    active = 1'b1;
    foreach (entry_words[n]) begin
      gap = tb_range(0, max_gap);
      if (gap > 0) begin
        entry_valid <= 1'b0;
        entry_data  <= tb_rand64();
        repeat (gap) @(posedge clk);
      end
      entry_valid <= 1'b1;
      entry_data  <= entry_words[n];
      @(posedge clk);
    end
    entry_valid <= 1'b0;
    entry_data  <= tb_rand64();
    if (!credit_slot) plan_bulk_credits();
  endtask

  // Credits of 1 to 3 at random times, as many in all as the results need
  function automatic void plan_bulk_credits();
    int unsigned left = desc.count - 1;
    longint unsigned at = cycle;
    while (left > 0) begin
      credit_due_count.push_back(tb_range(1, left < 3 ? left : 3));
      left -= credit_due_count[$];
      at += tb_range(1, 2000);
      credit_due.push_back(at);
    end
  endfunction

  // Starts testing: the start rate is taken before run_i, or with it
  task automatic start_session(int unsigned div, bit start_paused);
    if (start_paused) begin
      set_rate(1'b1, DIV_MAX);
      @(posedge clk);
      run <= 1'b1;
      repeat (tb_range(5, 60)) @(posedge clk);
      check(!(mem_we || mem_re), "no operation while the session starts paused");
      set_rate(1'b0, div);
    end else if (tb_chance(50)) begin
      set_rate(1'b0, div);
      repeat (tb_range(0, 5)) @(posedge clk);
      run <= 1'b1;
    end else begin
      rate_req  <= rate_t'{pause: 1'b0, div: DIV_W'(div)};
      rate_wait <= 1'b1;
      run       <= 1'b1;
      do @(posedge clk); while (!(apply === 1'b1 && rate_wait === 1'b1));
      rate_wait <= 1'b0;
    end
    run_seen = 1'b1;
  endtask

  function automatic bit entry_region_ok();
    foreach (entry_words[n]) begin
      if (seed_ram[MEM_ENTRY_BASE+n] != entry_words[n]) begin
        tb_info($sformatf("seed memory word %0d: %016h, entry %016h", MEM_ENTRY_BASE + n,
                          seed_ram[MEM_ENTRY_BASE+n], entry_words[n]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      port_open <= rst_n === 1'b1 && run === 1'b1 && stop !== 1'b1 && !stopped;
      if (stop === 1'b1 && rst_n === 1'b1) stopped = 1'b1;
    end
  end

  // Random rate traffic while a session runs: throttles, raises and pauses
  task automatic rate_traffic(int unsigned pause_pct, int unsigned gap_max);
    int unsigned div;
    while (active && !done_seen && !stopped) begin
      repeat (tb_range(1, gap_max)) @(posedge clk);
      if (!active || done || stopped) break;
      if (tb_chance(pause_pct)) begin
        set_rate(1'b1, rate_now.div);
        repeat (tb_range(1, 300)) @(posedge clk);
        set_rate(1'b0, tb_range(DIV_MIN, DIV_MAX));
      end else begin
        div = tb_range(DIV_MIN, DIV_MAX);
        if (tb_chance(20)) begin
          // A second request before the first is taken supersedes it
          @(posedge clk);
          rate_req  <= rate_t'{pause: 1'b0, div: DIV_W'(div)};
          rate_wait <= 1'b1;
          @(posedge clk);
          rate_req <= rate_t'{pause: 1'b0, div: DIV_W'(tb_range(DIV_MIN, DIV_MAX))};
          do @(posedge clk); while (!(apply === 1'b1 && rate_wait === 1'b1) && rst_n === 1'b1);
          rate_wait <= 1'b0;
        end else begin
          set_rate(1'b0, div);
        end
      end
    end
  endtask

  // Waits for done_o and every result, or for the watchdog
  task automatic finish_session();
    while (!(done_seen && results_taken == desc.count)) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG && !rate_now.pause) begin
        tb_error($sformatf("no progress for %0d cycles: %0d of %0d port events, %0d of %0d results, done %0b",
                           WATCHDOG, event_pos, events.size(), results_taken, desc.count, done));
        break;
      end
    end
    repeat (4) @(posedge clk);
    check(res_pending == 1'b0, "res_pending_o low once every result is sent");
    check(message_pos == messages.size(), $sformatf("%0d of %0d REPAIR messages", message_pos,
                                                    messages.size()));
    check(accepted.size() == 0, "every REPAIR message followed by its load");
    check(result_pos == result_words.size(), "every result word taken");
    check(collar.errors == 0, "no collar error");
    foreach (reference.result[i]) tb_info(reference.describe(i));
    @(posedge clk);
    run    <= 1'b0;
    active = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // One whole session
  task automatic run_session(lhs_mem_desc session_desc, int unsigned div = DIV_MIN,
                             bit traffic = 1'b0, int unsigned pause_pct = 20,
                             int unsigned gap_max = 400, int unsigned max_gap = 3,
                             bit start_paused = 1'b0);
    prepare(session_desc);
    tb_info($sformatf("session: %s", desc.describe()));
    load_session(max_gap);
    repeat (tb_range(0, 4)) @(posedge clk);
    start_session(div, start_paused);
    if (traffic) begin
      exact_idle      = 1'b0;
      traffic_running = 1'b1;
      fork
        begin
          rate_traffic(pause_pct, gap_max);
          traffic_running = 1'b0;
        end
      join_none
    end
    finish_session();
    wait (!traffic_running);
    exact_idle = 1'b1;
  endtask

  // ===========================================================================
  // Memories
  // ===========================================================================

  // The collar memories of the descriptor's entries, with no fault
  function automatic void fit_collar(lhs_mem_desc session_desc);
    lhs_mem_model models[$];
    session_desc.models(models, tb_rand64());
    collar.clear();
    foreach (models[i]) collar.add_memory(models[i]);
  endfunction

  function automatic lhs_mem_desc one_memory(int unsigned addr_bits, int unsigned width,
                                             int unsigned col_mux_log2 = 0,
                                             int unsigned spare_rows = 2,
                                             int unsigned spare_ios = 2,
                                             int unsigned latency = 1,
                                             bit repair = 1'b1);
    lhs_mem_desc session_desc = new();
    session_desc.march_c_minus();
    session_desc.count       = 1;
    session_desc.repair      = repair;
    session_desc.order       = 1'b0;
    session_desc.backgrounds = 4'b0001;
    session_desc.entry[0].set(tb_range(0, MEM_MAX - 1), addr_bits, width, col_mux_log2, spare_rows,
                              spare_ios, latency);
    fit_collar(session_desc);
    return session_desc;
  endfunction

  function automatic lhs_mem_model mem0();
    return collar.memory(desc.entry[0].id);
  endfunction

  // ===========================================================================
  // Rate checks over the collar's runs (MBS-13, MBS-14)
  // ===========================================================================

  function automatic void check_runs(int unsigned first_run);
    for (int i = first_run; i < collar.runs.size(); i++) begin
      check(collar.runs[i].short_gaps == 0,
            {"MBS-14: a step followed by too few idle cycles: ", collar.runs[i].describe()});
      check(collar.runs[i].within_bound(), {"MBS-14: more than 4/d operations per cycle: ",
                                            collar.runs[i].describe()});
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // March C- on 1,024 fault-free words at divider 4 (MBS-13)
  task automatic test_clean();
    lhs_mem_desc session_desc = one_memory(10, 16);
    int unsigned first_run = collar.runs.size();
    bit          found = 1'b0;
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_PASS, "fault-free memory passes");
    for (int i = first_run; i < collar.runs.size(); i++) begin
      if (collar.runs[i].ops == 10 * 1024) begin
        found = 1'b1;
        tb_info({"March C- run: ", collar.runs[i].describe()});
        check(collar.runs[i].rate() >= 0.95, {"MBS-13: rate below 0.95: ", collar.runs[i].describe()});
      end
    end
    check(found, "one run of 10,240 operations at divider 4");
    check_runs(first_run);
  endtask

  // One fault class, which the model must see and the unit must match
  task automatic test_fault(string kind);
    lhs_mem_desc  session_desc = one_memory(5, 8, 1, 2, 2, tb_range(1, 4));
    lhs_mem_model mem = collar.memory(session_desc.entry[0].id);
    int unsigned  addr = tb_range(0, 31);
    int unsigned  other = (addr + tb_range(1, 31)) % 32;
    int unsigned  bit_index = tb_range(0, 7);
    int unsigned  other_bit = (bit_index + tb_range(0, 7)) % 8;

    if (other == addr) other = (addr + 1) % 32;
    case (kind)
      "stuck0":   mem.add_fault(lhs_mem_fault::stuck_at(addr, bit_index, 1'b0));
      "stuck1":   mem.add_fault(lhs_mem_fault::stuck_at(addr, bit_index, 1'b1));
      "tf_up":    mem.add_fault(lhs_mem_fault::transition(addr, bit_index, 1'b1));
      "tf_down":  mem.add_fault(lhs_mem_fault::transition(addr, bit_index, 1'b0));
      "cf_inv":   mem.add_fault(lhs_mem_fault::coupling_inv(other, other_bit, addr, bit_index, tb_chance(50)));
      "cf_idem":  mem.add_fault(lhs_mem_fault::coupling_idem(other, other_bit, addr, bit_index,
                                                              tb_chance(50), tb_chance(50)));
      "af_other": mem.add_fault(lhs_mem_fault::decoder_fault(addr, DEC_OTHER, other));
      "af_also":  mem.add_fault(lhs_mem_fault::decoder_fault(addr, DEC_ALSO, other));
      "af_none":  mem.add_fault(lhs_mem_fault::decoder_fault(addr, DEC_NONE, 0, tb_chance(50)));
      "row":      mem.add_fault(lhs_mem_fault::row_fault(tb_range(0, 15), tb_chance(50)));
      "io":       mem.add_fault(lhs_mem_fault::io_fault(bit_index, tb_chance(50)));
      "spare_row": begin
        mem.add_fault(lhs_mem_fault::row_fault(3, 1'b0));
        mem.add_fault(lhs_mem_fault::spare_row_cell(0, tb_range(0, 1), bit_index, tb_chance(50)));
      end
      "spare_io": begin
        mem.add_fault(lhs_mem_fault::io_fault(bit_index, 1'b1));
        mem.add_fault(lhs_mem_fault::spare_io_cell(0, addr, tb_chance(50)));
      end
      default: tb_error($sformatf("unknown fault class %s", kind));
    endcase
    session_desc.backgrounds = tb_chance(50) ? 4'b0001 : 4'b1111;
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.fail_count != 0 && reference.result[0].record.outcome != MEM_PASS,
          $sformatf("model detects the %s fault: %s", kind, reference.describe(0)));
  endtask

  // Rows and IOs together
  task automatic test_repair();
    lhs_mem_desc  session_desc = one_memory(6, 16, 2, 2, 2, 2);
    lhs_mem_model mem = collar.memory(session_desc.entry[0].id);
    lhs_repair_t  word;
    mem.add_fault(lhs_mem_fault::row_fault(5, 1'b1));
    mem.add_fault(lhs_mem_fault::io_fault(9, 1'b0));
    mem.add_fault(lhs_mem_fault::stuck_at(7, 3, 1'b1));
    run_session(session_desc, DIV_MIN);
    word = reference.result[0].record.repair;
    check(reference.result[0].record.outcome == MEM_REPAIRED && word.row[0].valid && word.io[0].valid,
          {"rows and IOs repair the memory: ", reference.describe(0)});
  endtask

  // Faulty new spare row, then faulty new spare IO, each with a rerun
  task automatic test_spare_new();
    lhs_mem_desc  session_desc = one_memory(5, 8, 1, 2, 0, 3);
    lhs_mem_model mem = collar.memory(session_desc.entry[0].id);
    mem.add_fault(lhs_mem_fault::row_fault(6, 1'b0));
    mem.add_fault(lhs_mem_fault::spare_row_whole(0, 1'b1));
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_REPAIRED && reference.result[0].record.reruns == 1
          && reference.result[0].record.bad_spares == 4'b0001,
          {"bad new spare row and a rerun: ", reference.describe(0)});

    session_desc = one_memory(5, 8, 0, 0, 2, 2);
    mem = collar.memory(session_desc.entry[0].id);
    mem.add_fault(lhs_mem_fault::io_fault(4, 1'b1));
    mem.add_fault(lhs_mem_fault::spare_io_cell(0, 17, 1'b0));
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_REPAIRED && reference.result[0].record.reruns == 1
          && reference.result[0].record.bad_spares == 4'b0100,
          {"bad new spare IO and a rerun: ", reference.describe(0)});

    // Both new spare rows bad: two reruns, then no spare left
    session_desc = one_memory(5, 8, 1, 2, 0, 1);
    mem = collar.memory(session_desc.entry[0].id);
    mem.add_fault(lhs_mem_fault::row_fault(2, 1'b1));
    mem.add_fault(lhs_mem_fault::spare_row_cell(0, 1, 7, 1'b0));
    mem.add_fault(lhs_mem_fault::spare_row_whole(1, 1'b0));
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_UNREPAIRABLE && reference.result[0].record.reruns == 2
          && reference.result[0].record.bad_spares == 4'b0011,
          {"both spare rows bad: ", reference.describe(0)});
  endtask

  // A faulty spare of PRIOR
  task automatic test_spare_prior();
    lhs_mem_desc  session_desc = one_memory(5, 8, 1, 2, 2, 1);
    lhs_mem_model mem = collar.memory(session_desc.entry[0].id);
    session_desc.entry[0].prior.row[1] = '{valid: 1'b1, row: 16'd9};
    session_desc.entry[0].prior.io[0]  = '{valid: 1'b1, bit_index: 6'd2};
    mem.add_fault(lhs_mem_fault::spare_row_cell(1, 0, 5, 1'b1));
    mem.add_fault(lhs_mem_fault::stuck_at(20, 4, 1'b0));
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_UNREPAIRABLE
          && reference.result[0].record.repair == session_desc.entry[0].prior,
          {"faulty prior spare row: ", reference.describe(0)});

    session_desc = one_memory(4, 8, 0, 0, 2, 1);
    mem = collar.memory(session_desc.entry[0].id);
    session_desc.entry[0].prior.io[1] = '{valid: 1'b1, bit_index: 6'd6};
    mem.add_fault(lhs_mem_fault::spare_io_whole(1, 1'b0));
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_UNREPAIRABLE,
          {"faulty prior spare IO: ", reference.describe(0)});
  endtask

  task automatic test_repair_off();
    lhs_mem_desc  session_desc = one_memory(5, 8, 1, 2, 2, 2, 1'b0);
    lhs_mem_model mem = collar.memory(session_desc.entry[0].id);
    mem.add_fault(lhs_mem_fault::stuck_at(3, 3, 1'b1));
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_FAIL && reference.result[0].messages.size() == 0,
          {"repair disabled: ", reference.describe(0)});
  endtask

  task automatic test_no_spares();
    lhs_mem_desc  session_desc = one_memory(5, 8, 1, 0, 0, 2);
    lhs_mem_model mem = collar.memory(session_desc.entry[0].id);
    mem.add_fault(lhs_mem_fault::stuck_at(3, 3, 1'b1));
    run_session(session_desc, DIV_MIN);
    check(reference.result[0].record.outcome == MEM_UNREPAIRABLE,
          {"no spares: ", reference.describe(0)});
  endtask

  // Geometry and latency corners, each with a fault and all backgrounds
  task automatic test_geometry(string kind);
    lhs_mem_desc  session_desc;
    lhs_mem_model mem;
    case (kind)
      "width1":  session_desc = one_memory(6, 1, 1, 1, 1, 2);
      "width64": session_desc = one_memory(6, 64, 1, 1, 2, 2);
      "lat1":    session_desc = one_memory(6, 12, 2, 1, 1, 1);
      "lat4":    session_desc = one_memory(6, 12, 2, 1, 1, 4);
      "mux1":    session_desc = one_memory(6, 24, 0, 2, 1, 2);
      "mux8":    session_desc = one_memory(6, 24, 3, 2, 1, 3);
      "words2":  session_desc = one_memory(1, 8, 1, 1, 1, 2);
      "words65536": session_desc = one_memory(16, 32, 3, 2, 2, 2);
      "saturate": session_desc = one_memory(16, 1, 0, 0, 0, 1, 1'b0);
      default: tb_error($sformatf("unknown geometry %s", kind));
    endcase
    mem = collar.memory(session_desc.entry[0].id);
    if (kind == "saturate") begin
      // Every r0 of March C- fails, three reads per word
      mem.add_fault(lhs_mem_fault::io_fault(0, 1'b1));
    end else if (kind == "words65536") begin
      mem.add_fault(lhs_mem_fault::stuck_at(65535, 31, 1'b0));
      mem.add_fault(lhs_mem_fault::stuck_at(12345, 0, 1'b1));
    end else begin
      mem.add_fault(lhs_mem_fault::stuck_at(tb_range(0, mem.words - 1), tb_range(0, mem.width - 1),
                                            tb_chance(50)));
      session_desc.backgrounds = 4'b1111;
      session_desc.order       = tb_chance(50);
    end
    run_session(session_desc, DIV_MIN);
    if (kind == "saturate") begin
      check(reference.result[0].record.fail_count == 16'hffff, {"FAIL_COUNT saturation: ", reference.describe(0)});
    end
  endtask

  // 16 memories of random geometry and faults
  task automatic test_mem16();
    lhs_mem_desc session_desc = new();
    session_desc.min_count     = 16;
    session_desc.max_count     = 16;
    session_desc.max_addr_bits = 5;
    session_desc.use_march_c   = 1'b1;
    if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
    fit_collar(session_desc);
    for (int i = 0; i < 16; i++) collar.memory(session_desc.entry[i].id).random_faults(tb_range(0, 2), 1'b1);
    run_session(session_desc, DIV_MIN);
    check(reference.result.size() == 16, "16 memory results");
  endtask

  // Each credit comes long after its result is taken, so the next result
  // waits queued for it (MBS-18)
  task automatic test_credit();
    lhs_mem_desc session_desc = new();
    session_desc.min_count     = 4;
    session_desc.max_count     = 8;
    session_desc.max_addr_bits = 4;
    session_desc.use_march_c   = 1'b1;
    if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
    fit_collar(session_desc);
    for (int i = 0; i < int'(session_desc.count); i++) begin
      collar.memory(session_desc.entry[i].id).random_faults(tb_range(0, 2), 1'b1);
    end
    credit_slot  = 1'b1;
    credit_wait  = 6000;
    credit_delay = 8000;
    run_session(session_desc, DIV_MIN);
    check(results_taken == session_desc.count, $sformatf("%0d of %0d results", results_taken,
                                                         session_desc.count));
  endtask

  // Each divider from 4 to 16, fixed for a session (MBS-14, 11.8)
  task automatic test_rate();
    lhs_mem_desc session_desc;
    int unsigned first_run;
    for (int div = DIV_MIN; div <= DIV_MAX; div++) begin
      session_desc = new();
      session_desc.max_count     = 2;
      session_desc.max_addr_bits = 5;
      if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
      fit_collar(session_desc);
      for (int i = 0; i < int'(session_desc.count); i++) begin
        collar.memory(session_desc.entry[i].id).random_faults(tb_range(0, 2));
      end
      first_run = collar.runs.size();
      divider_next    = div;
      divider_pending = 1'b1;
      run_session(session_desc, div);
      check_runs(first_run);
      for (int i = first_run; i < collar.runs.size(); i++) begin
        check(collar.runs[i].divider == div && collar.runs[i].long_gaps == 0,
              {"11.8: idle cycles as the divider gives: ", collar.runs[i].describe()});
      end
    end
  endtask

  // Throttles, raises and pauses in mid-run (MBS-15, MBS-16)
  task automatic test_pause();
    lhs_mem_desc session_desc;
    int unsigned first_run = collar.runs.size();
    repeat (4) begin
      session_desc = new();
      session_desc.max_count     = 3;
      session_desc.max_addr_bits = 6;
      if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
      fit_collar(session_desc);
      for (int i = 0; i < int'(session_desc.count); i++) begin
        collar.memory(session_desc.entry[i].id).random_faults(tb_range(0, 3), 1'b1);
      end
      run_session(session_desc, tb_range(DIV_MIN, DIV_MAX), 1'b1, 40, 60, 3, tb_chance(50));
    end
    check_runs(first_run);
    check(pauses_taken >= 4, $sformatf("%0d pauses taken", pauses_taken));
    tb_info($sformatf("%0d rates taken, longest wait %0d cycles", apply_waits, max_apply_wait));
    tb_info($sformatf("debug segment read in %0d pauses, %0d in a first pass, up to %0d fails", debug_pauses,
                      debug_fail_counts, debug_fails_max));
    check(debug_pauses != 0 && debug_fail_counts != 0 && debug_fails_max != 0,
          "11.11: no pause with fails in a first pass to read the debug segment in");
  endtask

  // stop_i at a random point: the port goes quiet and queued results drain
  task automatic test_stop();
    lhs_mem_desc session_desc;
    int unsigned at;
    repeat (6) begin
      session_desc = new();
      session_desc.max_count     = 4;
      session_desc.max_addr_bits = 5;
      if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
      fit_collar(session_desc);
      for (int i = 0; i < int'(session_desc.count); i++) begin
        collar.memory(session_desc.entry[i].id).random_faults(tb_range(0, 3), 1'b1);
      end
      prepare(session_desc);
      load_session(2);
      start_session(tb_range(DIV_MIN, 8), 1'b0);
      at = tb_range(1, events.size() > 1 ? events.size() - 1 : 1);
      while (event_pos < at && !done) @(posedge clk);
      repeat (tb_range(0, 6)) @(posedge clk);
      stop <= 1'b1;
      @(posedge clk);
      stop <= tb_chance(50);
      repeat (20) @(posedge clk);
      stop <= 1'b0;
      check(results <= memories_done && results + 1 >= memories_done,
            $sformatf("results_o %0d after stop with %0d memories through their port events", results,
                      memories_done));

      // Results queued before the stop still drain
      while (results_taken < results && cycle - last_progress < WATCHDOG) @(posedge clk);
      repeat (RESULT_WORDS * 40) @(posedge clk);
      check(results_taken == results, $sformatf("%0d of %0d results after stop", results_taken, results));
      check(res_pending == 1'b0, "res_pending_o low once queued results are sent");
      check(collar.errors == 0, "no collar error");
      @(posedge clk);
      run    <= 1'b0;
      active = 1'b0;
      repeat (3) @(posedge clk);
    end
  endtask

  // Engine reset in mid-run, then a session from the first cycle after it
  task automatic test_reset();
    lhs_mem_desc session_desc;
    repeat (3) begin
      session_desc = new();
      session_desc.max_count     = 3;
      session_desc.max_addr_bits = 5;
      if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
      fit_collar(session_desc);
      prepare(session_desc);
      load_session(2);
      start_session(DIV_MIN, 1'b0);
      while (event_pos < events.size() / 2 && !done) @(posedge clk);
      #0.1 rst_n = 1'b0;
      idle_inputs();
      active = 1'b0;
      repeat (tb_range(2, 10)) @(posedge clk);
      #0.1 rst_n = 1'b1;

      // load_i in the first cycle after the reset ends
      session_desc = new();
      session_desc.max_count     = 2;
      session_desc.max_addr_bits = 4;
      if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
      fit_collar(session_desc);
      prepare(session_desc);
      cfg    = desc.cfg();
      load   = 1'b1;
      active = 1'b1;
      @(posedge clk);
      load <= 1'b0;
      foreach (entry_words[n]) begin
        @(posedge clk);
        entry_valid <= 1'b1;
        entry_data  <= entry_words[n];
      end
      @(posedge clk);
      entry_valid <= 1'b0;
      start_session(tb_range(DIV_MIN, DIV_MAX), 1'b0);
      finish_session();
    end
  endtask

  // Random geometry, algorithm, faults and rates
  task automatic test_random();
    lhs_mem_desc session_desc;
    int unsigned sessions = 6;
    void'($value$plusargs("sessions=%d", sessions));
    repeat (sessions) begin
      session_desc = new();
      session_desc.max_count     = 4;
      session_desc.max_addr_bits = 6;
      session_desc.prior_percent = 40;
      if (!session_desc.randomize()) $fatal(1, "descriptor randomization failed");
      fit_collar(session_desc);
      for (int i = 0; i < int'(session_desc.count); i++) begin
        collar.memory(session_desc.entry[i].id).random_faults(tb_range(0, 4), 1'b1);
      end
      res_ready_pct = tb_range(20, 100);
      msg_ready_pct = tb_range(20, 100);
      credit_slot   = tb_chance(60);
      run_session(session_desc, tb_range(DIV_MIN, DIV_MAX), tb_chance(60), 20, 300,
                  tb_range(0, 4), tb_chance(20));
    end
    check_runs(0);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int    seed;
    string test_name;
    string fault_name;

    `LHS_TB_SEED(seed)
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    trace_ram = $test$plusargs("trace_ram");
    idle_inputs();
    collar = new(mem_if, "collar");
    collar.ack_slack = 0;
    collar.checking  = 1'b0;
    reset_monitor();
    fork
      collar.run();
      monitor();
      responder();
    join_none

    repeat (5) @(posedge clk);
    #0.1 rst_n = 1'b1;
    collar.checking = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "clean":       test_clean();
      "fault": begin
        if (!$value$plusargs("fault=%s", fault_name)) fault_name = "stuck0";
        test_fault(fault_name);
      end
      "repair":      test_repair();
      "spare_new":   test_spare_new();
      "spare_prior": test_spare_prior();
      "repair_off":  test_repair_off();
      "no_spares":   test_no_spares();
      "geometry": begin
        if (!$value$plusargs("geometry=%s", fault_name)) fault_name = "width1";
        test_geometry(fault_name);
      end
      "mem16":       test_mem16();
      "credit":      test_credit();
      "rate":        test_rate();
      "pause":       test_pause();
      "stop":        test_stop();
      "reset":       test_reset();
      "random":      test_random();
      default:       tb_error($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    tb_info($sformatf("%0d new repair words, longest %0d cycles from REPAIR taken to the write, %0d verified",
                      new_words, longest_freed, verified_pulses));
    if (tb_errors == 0 && tb_checks > 20) begin
      $display("%0d checks", tb_checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d checks", tb_errors, tb_checks);
    end
    $finish;
  end

endmodule

// =============================================================================
// tb_lhs_eng_mem.svh
// Memory sessions of the engine testbench
// =============================================================================

// Outcomes, fail counts and repair words are checked by the memory BIST unit
// testbench and the top-level scoreboard, so none is predicted here.

  // ===========================================================================
  // Descriptor
  // ===========================================================================

  localparam logic [1:0] OP_R0 = 2'b00;
  localparam logic [1:0] OP_R1 = 2'b01;
  localparam logic [1:0] OP_W0 = 2'b10;
  localparam logic [1:0] OP_W1 = 2'b11;

  typedef struct {
    int unsigned id;
    int unsigned addr_bits;
    int unsigned width;
    int unsigned col_mux;
    int unsigned spare_rows;
    int unsigned spare_ios;
    int unsigned latency;
    lhs_repair_t prior;
    bit          faulty;
  } mem_entry_tb_t;

  typedef struct {
    int unsigned                 count;
    bit                          repair;
    bit                          order;
    logic [NUM_BACKGROUNDS-1:0]  backgrounds;
    int unsigned                 elements;
    march_elem_t [MARCH_MAX-1:0] elem;
    mem_entry_tb_t               entry[MEM_MAX];
  } mem_desc_tb_t;

  function automatic march_elem_t march_elem(input bit down, input int unsigned count,
                                             input logic [11:0] ops);
    march_elem_t e;
    e       = '0;
    e.down  = down;
    e.count = MARCH_OP_IDX_W'(count);
    for (int unsigned j = 0; j < count; j++) begin
      e.op[j] = march_op_t'(ops[2*j+:2]);
    end
    return e;
  endfunction

  // March C-: up w0; up r0 w1; up r1 w0; down r0 w1; down r1 w0; up r0
  function automatic void march_c_minus(inout mem_desc_tb_t d);
    d.elem     = '0;
    d.elem[0]  = march_elem(1'b0, 1, {10'd0, OP_W0});
    d.elem[1]  = march_elem(1'b0, 2, {8'd0, OP_W1, OP_R0});
    d.elem[2]  = march_elem(1'b0, 2, {8'd0, OP_W0, OP_R1});
    d.elem[3]  = march_elem(1'b1, 2, {8'd0, OP_W1, OP_R0});
    d.elem[4]  = march_elem(1'b1, 2, {8'd0, OP_W0, OP_R1});
    d.elem[5]  = march_elem(1'b0, 1, {10'd0, OP_R0});
    d.elements = 6;
  endfunction

  // Small random memories with distinct ids. The memory at fault_index has a
  // stuck cell and a spare row, and starts from an empty PRIOR.
  function automatic mem_desc_tb_t random_mem_desc(input int unsigned count,
                                                   input int fault_index);
    mem_desc_tb_t d;
    int unsigned  ids[$];
    for (int unsigned i = 0; i < MEM_MAX; i++) ids.push_back(i);
    ids.shuffle();
    d.count       = count;
    d.repair      = 1'b1;
    d.order       = 1'($urandom_range(0, 1));
    d.backgrounds = NUM_BACKGROUNDS'(1) << $urandom_range(0, NUM_BACKGROUNDS - 1);
    march_c_minus(d);
    for (int unsigned i = 0; i < MEM_MAX; i++) begin
      mem_entry_tb_t e;
      e.id         = ids[i];
      e.addr_bits  = $urandom_range(3, 6);
      e.col_mux    = $urandom_range(0, 2);
      e.width      = ($urandom_range(0, 3) == 0) ? 64 : $urandom_range(1, 40);
      e.spare_rows = $urandom_range(0, MEM_SPARES_MAX);
      e.spare_ios  = $urandom_range(0, MEM_SPARES_MAX);
      e.latency    = $urandom_range(1, MEM_LAT_MAX);
      e.prior      = '0;
      e.faulty     = (int'(i) == fault_index);
      if (e.faulty) begin
        e.spare_rows = $urandom_range(1, MEM_SPARES_MAX);
      end else if (e.spare_rows != 0 && $urandom_range(0, 1) == 1) begin
        e.prior.row[0].valid = 1'b1;
        e.prior.row[0].row   = MEM_ADDR_W'($urandom_range(0, (1 << (e.addr_bits - e.col_mux)) - 1));
      end else if (e.spare_ios != 0 && $urandom_range(0, 1) == 1) begin
        e.prior.io[0].valid     = 1'b1;
        e.prior.io[0].bit_index = MEM_BIT_W'($urandom_range(0, e.width - 1));
      end
      d.entry[i] = e;
    end
    return d;
  endfunction

  // Operations of one fault-free memory: one pass per background
  function automatic int unsigned memory_ops(input mem_desc_tb_t d, input int unsigned i);
    int unsigned per_word;
    per_word = 0;
    for (int unsigned e = 0; e < d.elements; e++) per_word += d.elem[e].count;
    return per_word * $countones(d.backgrounds) * (1 << d.entry[i].addr_bits);
  endfunction

  // Operations of one memory over all its passes, for pacing the tests
  function automatic int unsigned ops_estimate(input mem_desc_tb_t d);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < d.count; i++) begin
      n += memory_ops(d, i) * (d.entry[i].faulty ? 2 : 1);
    end
    return n;
  endfunction

  // ===========================================================================
  // Collar model
  // ===========================================================================

  lhs_mem_model collar[MEM_MAX];
  logic [63:0]  read_slot[MEM_LAT_MAX];

  typedef struct {
    int unsigned     id;
    lhs_repair_t     word;
    longint unsigned cycle;
  } rep_write_t;

  rep_write_t      rep_writes[$];
  int unsigned     ops_total;
  longint unsigned first_op_cycle;
  longint unsigned last_op_cycle;
  logic [3:0]      last_op_id;
  bit              last_cycle_op;

  // Port counts at the fall of mem_en_o
  bit              mem_en_q;
  longint unsigned mem_stop_cycle;
  int unsigned     mem_stop_ops;
  int unsigned     mem_stop_writes;

  function automatic void configure_collars(input mem_desc_tb_t d);
    foreach (collar[i]) collar[i] = null;
    for (int unsigned i = 0; i < d.count; i++) begin
      mem_entry_tb_t e;
      e = d.entry[i];
      collar[e.id] = new(e.id, e.addr_bits, e.width, e.col_mux, e.spare_rows, e.spare_ios,
                         e.latency, {$urandom(), $urandom()});
      if (e.faulty) begin
        collar[e.id].add_fault(lhs_mem_fault::stuck_at(
            $urandom_range(0, (1 << e.addr_bits) - 1), $urandom_range(0, e.width - 1),
            1'($urandom_range(0, 1))));
      end
    end
  endfunction

  // Reads return LATENCY cycles later. Every other cycle, and every bit above
  // the memory's width, carries noise that the engine must ignore.
  always @(posedge clk) begin
    logic [63:0] next[MEM_LAT_MAX];
    for (int k = 0; k < MEM_LAT_MAX; k++) begin
      next[k] = (k + 1 < MEM_LAT_MAX) ? read_slot[k+1] : {$urandom(), $urandom()};
    end
    if (por_n && mem_en && mem_re && collar[mem_id] != null) begin
      next[collar[mem_id].latency-1] = collar[mem_id].read(int'(mem_addr))
                                     | ({$urandom(), $urandom()} & ~collar[mem_id].width_mask);
    end
    if (por_n && mem_en && mem_we && collar[mem_id] != null) begin
      collar[mem_id].write(int'(mem_addr), mem_wdata);
    end
    if (por_n && rep_we) begin
      rep_writes.push_back('{id: rep_id, word: lhs_repair_t'(rep_data), cycle: cycle});
      if (collar[rep_id] != null) begin
        collar[rep_id].load_repair(lhs_repair_t'(rep_data));
      end
    end
    if (!por_n) begin
      foreach (collar[i]) begin
        if (collar[i] != null) collar[i].reset_repair();
      end
    end
    read_slot <= next;
    mem_rdata <= next[0];
  end

  // ===========================================================================
  // Port checks
  // ===========================================================================

  always @(posedge clk) begin
    if (por_n) begin
      if (mem_we && mem_re) fail("memory write and read in one cycle");
      if (!mem_en && (mem_we || mem_re || (|mem_id) || (|mem_addr) || (|mem_wdata))) begin
        fail("memory port output without mem_en_o");
      end
      if ((mem_we || mem_re) && last_cycle_op && mem_id != last_op_id) begin
        fail("memory selection changed between operations");
      end
      if (!(mem_we || mem_re) && ((|mem_addr) || (|mem_wdata))) begin
        fail("address or write data without an operation");
      end
      if (rep_we && eng_rst_n && (!mem_en || mem_we || mem_re)) begin
        fail("repair write outside mem_en_o or with an operation");
      end
      if (!rep_we && ((|rep_id) || (|rep_data))) fail("repair id or data without a write");
      if (mem_expected && (scan_en || (|shift_en) || capture_full || capture_half)) begin
        fail("scan activity in a memory session");
      end
      if (mem_we || mem_re) begin
        if (pause_hold) fail("memory operation while paused");
        ops_total++;
        if (first_op_cycle == 0) first_op_cycle = cycle;
        last_op_cycle = cycle;
        last_op_id    = mem_id;
      end
      last_cycle_op = mem_we || mem_re;
      if (mem_en_q && !mem_en) begin
        mem_stop_cycle  = cycle;
        mem_stop_ops    = ops_total;
        mem_stop_writes = rep_writes.size();
      end
      mem_en_q = mem_en;
    end
  end

  // ===========================================================================
  // Central side
  // ===========================================================================

  logic        [63:0] mem_words          [$];
  repair_msg_t        repair_msgs        [$];
  longint unsigned    repair_msg_cycle   [$];
  int unsigned        mem_results_started;
  int unsigned        mem_credits_sent;
  int unsigned        mem_credit_errors;
  int unsigned        mem_cred_owed;
  int unsigned        mem_cred_delay;
  bit                 mem_cred_hold;
  longint unsigned    grant_cycle;
  longint unsigned    done_cycle;

  function automatic void mem_result_word(input logic [3:0] t, input logic [63:0] w);
    if (!mem_expected || t != tag) order_errors++;
    if (mem_words.size() % 4 == 0) begin
      mem_results_started++;
      if (mem_results_started > mem_credits_sent) mem_credit_errors++;
    end
    mem_words.push_back(w);
    if (mem_words.size() % 4 == 0) mem_cred_owed++;
  endfunction

  function automatic void mem_repair_msg(input logic [3:0] t, input logic [63:0] w);
    if (!mem_expected || t != tag || done_count != 0) order_errors++;
    repair_msgs.push_back(repair_msg_t'(w));
    repair_msg_cycle.push_back(cycle);
  endfunction

  // The session row gives one credit back each time the log takes a result
  always @(posedge cclk) begin
    if (done_count != 0 && done_cycle == 0) done_cycle = cycle;
    if (!mem_cred_hold && mem_cred_owed != 0) begin
      if (mem_cred_delay != 0) begin
        mem_cred_delay--;
      end else begin
        send(DN_MEM_CRED, tag, 64'd1);
        mem_credits_sent++;
        mem_cred_owed--;
        mem_cred_delay = $urandom_range(0, 24);
      end
    end
  end

  function automatic void clear_mem_model();
    mem_words.delete();
    repair_msgs.delete();
    repair_msg_cycle.delete();
    rep_writes.delete();
    mem_results_started = 0;
    mem_credits_sent    = 0;
    mem_credit_errors   = 0;
    mem_cred_owed       = 0;
    mem_cred_delay      = 0;
    mem_done_payload    = '0;
    ops_total           = 0;
    first_op_cycle      = 0;
    last_op_cycle       = 0;
    done_cycle          = 0;
    mem_stop_cycle      = 0;
    mem_stop_ops        = 0;
    mem_stop_writes     = 0;
  endfunction

  function automatic void send_mem_config(input mem_desc_tb_t d);
    mdesc_w0_t    w0;
    mdesc_march_t march;
    mdesc_entry_t e;
    w0             = '0;
    w0.magic       = MDESC_MAGIC;
    w0.count       = MEM_COUNT_W'(d.count);
    w0.repair      = d.repair;
    w0.order       = addr_order_e'(d.order);
    w0.backgrounds = d.backgrounds;
    w0.elements    = 4'(d.elements);
    send(DN_CONFIG, tag, w0);
    march.elem = d.elem[3:0];
    send(DN_CONFIG, tag, march);
    march.elem = d.elem[7:4];
    send(DN_CONFIG, tag, march);
    send(DN_CONFIG, tag, '0);
    for (int unsigned i = 0; i < d.count; i++) begin
      e              = '0;
      e.id           = MEM_IDX_W'(d.entry[i].id);
      e.addr_bits    = MEM_ADDR_BITS_W'(d.entry[i].addr_bits);
      e.width        = MEM_WIDTH_W'(d.entry[i].width);
      e.col_mux_log2 = 2'(d.entry[i].col_mux);
      e.spare_rows   = 2'(d.entry[i].spare_rows);
      e.spare_ios    = 2'(d.entry[i].spare_ios);
      e.latency      = MEM_LAT_W'(d.entry[i].latency);
      send(DN_CONFIG, tag, e);
      send(DN_CONFIG, tag, 64'(d.entry[i].prior));
    end
    configure_collars(d);
  endfunction

  // START of the memory kind, READY, start grant at divider 16
  task automatic start_mem_session(input bit hold_credits);
    int unsigned seq;
    clear_model();
    reset_checker(1'b0, DIV_MAX);
    mem_expected     = 1'b1;
    mem_cred_hold    = hold_credits;
    mem_credits_sent = 1;
    seq_next         = 0;
    epoch            = '0;
    send(DN_START, tag, 64'(KIND_MEMORY) << 7);
    wait_iso(ISO_READY, 400);
    grant_cycle = cycle;
    seq         = send_rate(DIV_MAX, 1'b0, 1'b1, epoch);
    wait_rate_done(seq, 400);
  endtask

  task automatic wait_ops(input int unsigned n, input int unsigned bound);
    int unsigned k;
    k = 0;
    while (ops_total < n && done_count == 0 && k < bound) begin
      eng_cycles(1);
      k++;
    end
  endtask

  task automatic wait_mem_words(input int unsigned n, input int unsigned bound);
    int unsigned k;
    k = 0;
    while (mem_words.size() < n && k < bound) begin
      @(posedge cclk);
      k++;
    end
    check(mem_words.size() == n, $sformatf("%0d MEM_RESULT words, expected %0d", mem_words.size(),
                                           n));
  endtask

  // Gives the credits still owed in one MEM_CRED and checks that no result
  // follows the last one
  task automatic release_mem_credits(input int unsigned results);
    int unsigned more;
    mem_cred_hold = 1'b1;
    more = (results > mem_credits_sent) ? results - mem_credits_sent : 0;
    if (more != 0) begin
      send(DN_MEM_CRED, tag, 64'(more));
      mem_credits_sent += more;
    end
    wait_mem_words(4 * results, 20000);
    send(DN_MEM_CRED, tag, 64'd3);
    mem_credits_sent += 3;
    eng_cycles(400);
    check(mem_words.size() == 4 * results, "no result beyond the count");
  endtask

  // Results, repair writes and messages of a session that ended with
  // the given number of results
  function automatic void check_mem_results(input mem_desc_tb_t d, input int unsigned results);
    int unsigned index_of[int unsigned];
    int unsigned msgs_of  [int unsigned];
    int unsigned group;
    int unsigned last_id;
    lhs_repair_t     last_word[int unsigned];
    repair_msg_t     pending  [$];
    longint unsigned pending_cycle[$];

    check(mem_credit_errors == 0, $sformatf("%0d results started without a credit",
                                            mem_credit_errors));
    check(mem_words.size() == 4 * results, "four MEM_RESULT words per result");
    for (int unsigned i = 0; i < d.count; i++) index_of[d.entry[i].id] = i;

    // Repair writes: memories in descriptor order, PRIOR first, and every
    // other word announced by REPAIR with the memory's index and written only
    // after the central side has read that REPAIR
    pending       = repair_msgs;
    pending_cycle = repair_msg_cycle;
    group   = 0;
    last_id = MEM_MAX;
    foreach (rep_writes[w]) begin
      rep_write_t r;
      r = rep_writes[w];
      if (r.id != last_id) begin
        check(index_of.exists(r.id) && index_of[r.id] == group,
              $sformatf("repair write %0d to memory %0d out of order", w, r.id));
        if (index_of.exists(r.id)) begin
          check(r.word == d.entry[index_of[r.id]].prior,
                $sformatf("first repair write of memory %0d is not PRIOR", r.id));
        end
        group++;
        last_id = r.id;
      end else if (index_of.exists(r.id) && r.word != d.entry[index_of[r.id]].prior) begin
        int found;
        found = -1;
        foreach (pending[m]) begin
          if (found < 0 && pending[m].word == r.word && pending[m].index == MEM_IDX_W'(index_of[r.id])) begin
            found = m;
          end
        end
        check(found >= 0, $sformatf("repair word %h of memory %0d never sent in REPAIR", r.word,
                                    r.id));
        if (found >= 0) begin
          check(pending_cycle[found] < r.cycle,
                $sformatf("repair word %h of memory %0d written in cycle %0d, its REPAIR read in %0d",
                          r.word, r.id, r.cycle, pending_cycle[found]));
          pending.delete(found);
          pending_cycle.delete(found);
        end
      end
      last_word[r.id] = r.word;
    end
    check(pending.size() == 0, $sformatf("%0d REPAIR messages without their load",
                                         pending.size()));

    // REPAIR only where a pass can fail
    foreach (repair_msgs[m]) begin
      int unsigned i;
      i = repair_msgs[m].index;
      if (!msgs_of.exists(i)) msgs_of[i] = 0;
      msgs_of[i]++;
      check(i < d.count && d.entry[i].faulty, $sformatf("REPAIR for fault-free memory %0d", i));
    end
    for (int unsigned i = 0; i < results; i++) begin
      if (d.entry[i].faulty && d.repair && d.entry[i].spare_rows != 0) begin
        check(msgs_of.exists(i), $sformatf("no REPAIR for memory %0d with a stuck cell", i));
      end
    end

    // Results in memory order, each naming its memory and the word it ends on
    for (int unsigned r = 0; r < results; r++) begin
      lhs_mem_record_t rec;
      rec = {mem_words[4*r+3], mem_words[4*r+2], mem_words[4*r+1], mem_words[4*r]};
      check(rec.index == MEM_IDX_W'(r), $sformatf("result %0d has index %0d", r, rec.index));
      check(rec.id == MEM_IDX_W'(d.entry[r].id), $sformatf("result %0d has id %0d", r, rec.id));
      check(rec.part == '0 && rec.kind == KIND_LOGIC && rec.tag == '0,
            $sformatf("result %0d carries part, kind or tag", r));
      check(rec.reserved3 == '0, $sformatf("result %0d beat 3 not zero", r));
      check(last_word.exists(d.entry[r].id) && rec.repair == last_word[d.entry[r].id],
            $sformatf("result %0d repair word is not the last one loaded", r));
      if (!d.entry[r].faulty) begin
        check(rec.repair == d.entry[r].prior,
              $sformatf("fault-free memory %0d does not end on PRIOR", r));
      end
    end
  endfunction

  // Results that an abort leaves queued in a session of fault-free memories,
  // each of them one PRIOR load and one pass (MBS-17, MBS-20). hi counts the
  // memories whose operations all issued before mem_en_o fell. lo counts
  // those whose last operation came 32 cycles or more before the fall, or
  // whose successor's PRIOR load did, time enough for the last read to
  // return (4 cycles, MBS-2), be compared (13, MBS-15) and its result to be
  // queued.
  function automatic void abort_result_bounds(input mem_desc_tb_t d, output int unsigned lo,
                                              output int unsigned hi);
    longint unsigned ops;
    longint unsigned ended;
    bit              settled;
    lo      = 0;
    hi      = 0;
    ops     = 0;
    settled = 1'b1;
    if (mem_stop_cycle == 0) return;
    for (int unsigned i = 0; i < d.count; i++) begin
      ops += memory_ops(d, i);
      if (ops > mem_stop_ops) break;
      hi++;
      ended = (i + 1 < mem_stop_writes) ? rep_writes[i+1].cycle : last_op_cycle;
      settled &= ended + 32 <= mem_stop_cycle;
      if (settled) lo++;
    end
  endfunction

  // Session that ended with DONE
  function automatic void check_mem_done(input mem_desc_tb_t d, input int unsigned throttles,
                                         input bit rate_fixed);
    lhs_mem_sess_record_t beat;
    logic [63:0]          done_want;
    check(order_errors == 0, "message order");
    check(done_count == 1 && aborted_count == 0, "one DONE");
    check(stall_count == 0 && loaded_count == 0, "no STALL or LOADED in a memory session");
    check(seed_cred_sum == 0 && exp_cred_sum == 0, "no stream credits in a memory session");
    check(result_beat.size() == 1, $sformatf("%0d RESULT words", result_beat.size()));
    done_want                                         = '0;
    done_want[MEM_RESULTS_LSB+:MEM_COUNT_W] = MEM_COUNT_W'(d.count);
    check(mem_done_payload == done_want, $sformatf("DONE payload %h", mem_done_payload));
    beat = '0;
    if (result_beat.size() == 1) beat[127:64] = result_beat[0];
    check(beat.stalls == '0, "stalls of a memory session");
    check(beat.throttles == 16'(throttles), $sformatf("throttles %0d, expected %0d",
                                                      beat.throttles, throttles));
    check(ops_total != 0, "memory operations");
    check(longint'(beat.cycles) >= last_op_cycle - first_op_cycle + 1
          && longint'(beat.cycles) <= done_cycle - grant_cycle,
          $sformatf("cycles %0d for an operation span of %0d", beat.cycles,
                    last_op_cycle - first_op_cycle + 1));
    if (rate_fixed) begin
      // At most 4/16 operations per cycle at divider 16, the last step's idle
      // cycles counted in
      check(4 * ops_total <= (last_op_cycle - first_op_cycle + 1) + 3 * MARCH_OPS_MAX,
            $sformatf("%0d operations in %0d cycles at divider 16", ops_total,
                      last_op_cycle - first_op_cycle + 1));
    end
    check(reset_fall_cycle > last_op_cycle && clamp_fall_cycle == reset_fall_cycle + 4
          && req_fall_cycle == clamp_fall_cycle + 4, "release order after the test");
    check(!clamp && !quiesce_req && !part_reset && !mem_en, "partition returned");
    check_iso_sequence();
  endfunction

  function automatic void report_mem_session(input mem_desc_tb_t d);
    $display("%0d memories, %0d operations over %0d cycles, %0d repair writes, %0d REPAIR, %0d results",
             d.count, ops_total, last_op_cycle - first_op_cycle + 1, rep_writes.size(),
             repair_msgs.size(), mem_words.size() / 4);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Results held back until DONE, then released in one credit message
  task automatic test_mem();
    mem_desc_tb_t d;
    if ($test$plusargs("repair_hold")) begin
      test_mem_repair_hold();
      return;
    end
    d   = random_mem_desc($urandom_range(2, 4), $urandom_range(0, 1));
    tag = 4'd3;
    send_mem_config(d);
    start_mem_session(1'b1);
    wait_end(400000);
    check(mem_results_started <= 1, $sformatf("%0d results before DONE with one credit",
                                              mem_results_started));
    release_mem_credits(d.count);
    check_mem_done(d, 0, 1'b1);
    check_mem_results(d, d.count);
    check_confirmations(0, seq_next - 1);
    report_mem_session(d);
  endtask

  // Raises, throttles and pauses at random points, credits as the row gives them
  task automatic test_mem_rates();
    mem_desc_tb_t d;
    int unsigned  seq;
    int unsigned  throttles;
    int unsigned  cur_div;
    int unsigned  est;
    int unsigned  div;
    d   = random_mem_desc(3, $urandom_range(0, 2));
    tag = 4'd11;
    send_mem_config(d);
    start_mem_session(1'b0);
    est       = ops_estimate(d);
    throttles = 0;
    cur_div   = DIV_MAX;
    while (ops_total < est * 3 / 5 && done_count == 0) begin
      eng_cycles($urandom_range(10, 300));
      if (done_count != 0) break;
      unique case ($urandom_range(0, 2))
        0: begin
          seq = send_rate(cur_div, 1'b1, 1'b0, epoch);
          wait_rate_done(seq, 2000);
          if (!rate_done_msg[int'(seq)].no_effect && rate_done_msg[int'(seq)].rate.pause) begin
            throttles++;
            pause_hold = 1'b1;
            eng_cycles($urandom_range(1, 200));
            pause_hold = 1'b0;
            seq        = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
            wait_rate_done(seq, 2000);
            cur_div = DIV_MAX;
          end
        end
        default: begin
          div = $urandom_range(DIV_MIN, DIV_MAX);
          seq = send_rate(div, 1'b0, 1'b0, epoch);
          wait_rate_done(seq, 2000);
          if (!rate_done_msg[int'(seq)].no_effect) begin
            check(!rate_done_msg[int'(seq)].rate.pause
                  && rate_done_msg[int'(seq)].rate.div == DIV_W'(div), "rate in force confirmed");
            if (div > cur_div) throttles++;
            cur_div = div;
          end
        end
      endcase
    end
    wait_end(400000);
    wait_mem_words(4 * d.count, 20000);
    check_mem_done(d, throttles, 1'b0);
    check_mem_results(d, d.count);
    check_confirmations(0, seq_next - 1);
    report_mem_session(d);
  endtask

  // ABORT in mid-test: queued results follow ABORTED, then a logic session
  // takes the seed memory back
  task automatic test_mem_abort();
    mem_desc_tb_t d;
    session_t     s;
    int unsigned  results;
    int unsigned  lo;
    int unsigned  hi;
    d   = random_mem_desc($urandom_range(2, 4), -1);
    tag = 4'd6;
    send_mem_config(d);
    start_mem_session(1'b1);
    wait_ops($urandom_range(ops_estimate(d) / 5, ops_estimate(d) * 4 / 5), 400000);
    send(DN_ABORT, tag, '0);
    wait_end(4000);
    check(done_count == 0 && aborted_count == 1, "ABORTED and no DONE");
    results = aborted_payload[0][MEM_RESULTS_LSB+:MEM_COUNT_W];
    check(aborted_payload[0][3:0] == 4'(STATUS_SOFTWARE_ABORT) && !aborted_payload[0][4],
          "ABORTED with SOFTWARE_ABORT");
    abort_result_bounds(d, lo, hi);
    check(results >= lo && results <= hi,
          $sformatf("ABORTED counts %0d results, %0d to %0d expected from %0d operations at the port",
                    results, lo, hi, mem_stop_ops));
    check(mem_results_started <= 1, "no result beyond the credit before ABORTED");
    eng_cycles(20);
    check(!mem_en && clamp && part_reset && quiesce_req, "memory port off and partition held");
    release_mem_credits(results);
    check(order_errors == 0 && stall_count == 0 && loaded_count == 0, "message order");
    check_mem_results(d, results);
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    eng_cycles(20);

    // A reseeded logic session reads its seeds through the same memory
    mem_expected = 1'b0;
    s = '{len: 6, patterns: 5, flush: 1, reseed: 1, window_exp: 1,
          ord: CAPTURE_FULL, db: 0, da: 1};
    tag = 4'd7;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(200000);
    check_record(s, 0, 1'b0);
  endtask

  // Engine reset during a repair write: the write keeps its cycle, the memory
  // port drops at once, and a memory session runs after the reset
  task automatic test_mem_reset();
    mem_desc_tb_t d;
    int unsigned  target;
    int unsigned  k;
    rep_write_t   w;
    logic [MEM_IDX_W-1:0] id_before;
    logic [REPAIR_W-1:0]  data_before;
    d   = random_mem_desc(3, 1);
    tag = 4'd9;
    send_mem_config(d);
    start_mem_session(1'b0);
    target = $urandom_range(1, 3);
    k      = 0;
    while (rep_writes.size() < target && done_count == 0 && k < 400000) begin
      @(posedge clk);
      k++;
    end
    check(rep_writes.size() == target, $sformatf("repair write %0d seen", target));
    // The write sampled at this edge was high in the cycle before it, so wait
    // for the next one and strike inside its cycle
    k = 0;
    while (!rep_we && k < 400000) begin
      @(posedge clk);
      #0.05;
      k++;
    end
    id_before   = rep_id;
    data_before = rep_data;
    #($urandom_range(10, 60) * 0.01);
    eng_rst_n <= 1'b0;
    #0.02;
    check(!mem_en && !mem_we && !mem_re && mem_addr == '0 && mem_wdata == '0,
          "memory port drops at the engine reset");
    check(rep_we && rep_id == id_before && rep_data == data_before,
          "repair write keeps its cycle");
    @(posedge clk);
    #0.05;
    check(!rep_we && rep_id == '0 && rep_data == '0, "repair write ends at the next edge");
    w = rep_writes[rep_writes.size() - 1];
    check(w.id == id_before && w.word == lhs_repair_t'(data_before), "the collar took the write");
    eng_cycles(40);
    check(clamp && part_reset && quiesce_req && !rep_we && !mem_en, "held during the engine reset");
    clear_model();
    eng_rst_n <= 1'b1;
    wait_link(400);
    k = 0;
    while (iso_hist.size() == 0 && k < 400) begin
      @(posedge cclk);
      k++;
    end
    check(iso_hist.size() != 0 && iso_hist[0].held && iso_hist[0].engine_reset,
          "held state reported after the engine reset");
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    eng_cycles(20);

    // First memory session after the reset
    d   = random_mem_desc(2, 0);
    tag = 4'd10;
    send_mem_config(d);
    start_mem_session(1'b0);
    wait_end(400000);
    wait_mem_words(4 * d.count, 20000);
    check_mem_done(d, 0, 1'b1);
    check_mem_results(d, d.count);
  endtask

  // Stretches the central clock once REPAIR is raised, so that the central
  // side reads the message thousands of engine cycles after its send, and
  // waits for the send. Gives the number of repair writes seen by then.
  task automatic hold_repair_read(output int unsigned writes);
    int unsigned k;
    k = 0;
    while (!u_dut.rep_msg_valid && done_count == 0 && k < 400000) begin
      @(posedge clk);
      k++;
    end
    check(u_dut.rep_msg_valid === 1'b1, "REPAIR raised");
    central_half = 5000.0;
    k = 0;
    while (u_dut.rep_msg_ready !== 1'b1 && k < 20000) begin
      @(posedge clk);
      k++;
    end
    check(u_dut.rep_msg_ready === 1'b1, "REPAIR written into the up FIFO");
    writes = rep_writes.size();
  endtask

  // A new repair word waits for the central read of its REPAIR, and an
  // engine reset between the send and the read leaves it unloaded
  task automatic test_mem_repair_hold();
    mem_desc_tb_t d;
    realtime      central_normal;
    int unsigned  writes;
    int unsigned  k;

    central_normal = central_half;
    d   = random_mem_desc(2, $urandom_range(0, 1));
    tag = 4'd4;
    send_mem_config(d);
    start_mem_session(1'b0);
    hold_repair_read(writes);
    eng_cycles($urandom_range(2000, 4000));
    check(repair_msgs.size() == 0, "REPAIR still unread while the central clock is held");
    check(rep_writes.size() == writes, $sformatf("%0d repair writes before the REPAIR was read",
                                                 rep_writes.size() - writes));
    central_half = central_normal;
    wait_end(400000);
    wait_mem_words(4 * d.count, 20000);
    check(repair_msgs.size() != 0 && rep_writes.size() > writes,
          "new word written after the REPAIR was read");
    check_mem_done(d, 0, 1'b1);
    check_mem_results(d, d.count);
    report_mem_session(d);
    eng_cycles(200);

    // Engine reset while the REPAIR waits in the up FIFO
    d   = random_mem_desc(2, $urandom_range(0, 1));
    tag = 4'd5;
    send_mem_config(d);
    start_mem_session(1'b0);
    hold_repair_read(writes);
    eng_cycles($urandom_range(4, 3000));
    check(repair_msgs.size() == 0 && rep_writes.size() == writes,
          "REPAIR unread and its word unloaded before the engine reset");
    eng_rst_n <= 1'b0;
    eng_cycles(40);
    central_half = central_normal;
    eng_cycles(6000);
    check(rep_writes.size() == writes,
          $sformatf("%0d repair writes after an engine reset with REPAIR unread",
                    rep_writes.size() - writes));
    check(clamp && part_reset && quiesce_req && !mem_en, "held during the engine reset");
    clear_model();
    eng_rst_n <= 1'b1;
    wait_link(4000);
    k = 0;
    while (iso_hist.size() == 0 && k < 400) begin
      @(posedge cclk);
      k++;
    end
    check(iso_hist.size() != 0 && iso_hist[0].held && iso_hist[0].engine_reset,
          "held state reported after the engine reset");
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    eng_cycles(400);
    check(rep_writes.size() == 0, "no repair write after the reset ends");
  endtask

  // A central reset drops the results still queued after DONE
  task automatic test_mem_link();
    mem_desc_tb_t d;
    int unsigned  words;
    int unsigned  k;
    d   = random_mem_desc(3, -1);
    tag = 4'd12;
    send_mem_config(d);
    start_mem_session(1'b1);
    wait_end(400000);
    check(done_count == 1, "DONE with results queued");
    eng_cycles(100);
    check(mem_words.size() <= 4, "one result sent with the credit held at START");

    // Credits for every result, and the link falls while they are sent
    words = mem_words.size();
    send(DN_MEM_CRED, tag, 64'(d.count));
    k = 0;
    while (mem_words.size() == words && k < 2000) begin
      @(posedge cclk);
      k++;
    end
    repeat ($urandom_range(0, 3)) @(posedge cclk);
    central_rst_n <= 1'b0;
    down_q.delete();
    eng_cycles(40);
    central_rst_n <= 1'b1;
    wait_link(4000);
    words = mem_words.size();
    $display("%0d MEM_RESULT words of %0d arrived before the link went down", words, 4 * d.count);
    k = 0;
    while (iso_hist.size() == 0 && k < 400) begin
      @(posedge cclk);
      k++;
    end
    check(iso_hist.size() != 0 && iso_hist[iso_hist.size() - 1].state == ISO_IDLE,
          "idle partition after the central reset");
    send(DN_MEM_CRED, tag, 64'd8);
    eng_cycles(2000);
    check(mem_words.size() == words, "no result after the link went down");

    // A new memory session on the same engine
    d   = random_mem_desc(2, 1);
    tag = 4'd13;
    send_mem_config(d);
    start_mem_session(1'b0);
    wait_end(400000);
    wait_mem_words(4 * d.count, 20000);
    check_mem_done(d, 0, 1'b1);
    check_mem_results(d, d.count);
  endtask

// =============================================================================
// tb_lhs_sess_mem.svh
// Memory sessions in the session table testbench
// =============================================================================

  // ===========================================================================
  // Memory descriptors
  // ===========================================================================

  // A descriptor as the specification lays it out: header, March elements
  // and one entry and prior repair word per memory
  typedef struct {
    int           count;
    bit           repair;
    bit           order;
    logic [3:0]   backgrounds;
    int           elements;
    march_elem_t  elem[MARCH_MAX];
    mdesc_entry_t entry[MEM_MAX];
    lhs_repair_t  prior[MEM_MAX];
  } tb_mdesc_t;

  function automatic march_elem_t random_elem();
    march_elem_t e;
    e       = '0;
    e.down  = 1'($urandom);
    e.count = 3'($urandom_range(1, MARCH_OPS_MAX));
    for (int j = 0; j < int'(e.count); j++) begin
      e.op[j] = march_op_t'($urandom);
    end
    return e;
  endfunction

  function automatic mdesc_entry_t random_entry();
    mdesc_entry_t e;
    e              = '0;
    e.id           = 4'($urandom);
    e.addr_bits    = 5'($urandom_range(0, 3) == 0 ? $urandom_range(1, 16) : $urandom_range(1, 6));
    e.width        = 7'($urandom_range(1, 64));
    e.col_mux_log2 = 2'($urandom_range(0, (e.addr_bits < 3) ? int'(e.addr_bits) : 3));
    e.spare_rows   = 2'($urandom_range(0, 2));
    e.spare_ios    = 2'($urandom_range(0, 2));
    e.latency      = 3'($urandom_range(1, 4));
    return e;
  endfunction

  // A prior repair word within the memory's spares, rows and width, with
  // no two valid entries on one row or one bit
  function automatic lhs_repair_t random_prior(mdesc_entry_t e);
    lhs_repair_t r;
    int          rows;
    r    = '0;
    rows = 1 << (int'(e.addr_bits) - int'(e.col_mux_log2));
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (n < int'(e.spare_rows) && $urandom_range(0, 1) == 1) begin
        r.row[n].valid = 1'b1;
        r.row[n].row   = 16'($urandom_range(0, rows - 1));
      end
      if (n < int'(e.spare_ios) && $urandom_range(0, 1) == 1) begin
        r.io[n].valid     = 1'b1;
        r.io[n].bit_index = 6'($urandom_range(0, int'(e.width) - 1));
      end
    end
    if (r.row[0].valid && r.row[1].valid && r.row[0].row == r.row[1].row) begin
      r.row[1] = '0;
    end
    if (r.io[0].valid && r.io[1].valid && r.io[0].bit_index == r.io[1].bit_index) begin
      r.io[1] = '0;
    end
    return r;
  endfunction

  function automatic tb_mdesc_t random_mdesc(int count);
    tb_mdesc_t d;
    d.count       = count;
    d.repair      = 1'($urandom);
    d.order       = 1'($urandom);
    d.backgrounds = 4'($urandom_range(1, 15));
    d.elements    = $urandom_range(1, MARCH_MAX);
    for (int e = 0; e < MARCH_MAX; e++) begin
      d.elem[e] = (e < d.elements) ? random_elem() : '0;
    end
    for (int m = 0; m < MEM_MAX; m++) begin
      d.entry[m] = random_entry();
      d.prior[m] = random_prior(d.entry[m]);
    end
    return d;
  endfunction

  function automatic void mdesc_words(tb_mdesc_t d, ref logic [63:0] words[$]);
    mdesc_w0_t    w0;
    mdesc_march_t m;
    words.delete();
    w0             = '0;
    w0.magic       = MDESC_MAGIC;
    w0.count       = MEM_COUNT_W'(d.count);
    w0.repair      = d.repair;
    w0.order       = addr_order_e'(d.order);
    w0.backgrounds = d.backgrounds;
    w0.elements    = 4'(d.elements);
    words.push_back(64'(w0));
    for (int w = 0; w < 2; w++) begin
      for (int i = 0; i < 4; i++) begin
        m.elem[i] = d.elem[4*w+i];
      end
      words.push_back(64'(m));
    end
    words.push_back(64'd0);
    for (int n = 0; n < d.count; n++) begin
      words.push_back(64'(d.entry[n]));
      words.push_back(64'(d.prior[n]));
    end
  endfunction

  // Places a memory descriptor and queues its command. Words of the first
  // read past the descriptor's end hold junk, and err_index gives a word
  // whose read fails (-1 for none).
  function automatic void launch_mem(int p, logic [63:0] words[$], int target_div,
                                     int err_index = -1, bit logic_kind = 1'b0,
                                     bit near_page = 1'b0);
    lhs_cmd_t    cmd;
    int unsigned addr;
    mdesc_w0_t   w0;
    if (near_page) begin
      next_addr = ((next_addr + 32'h0FFF) & ~32'h0FFF) + 32'h1000 - 32'(64 * $urandom_range(1, 3));
    end
    addr      = next_addr;
    next_addr = next_addr + 64 * ((words.size() + 7) / 8);
    for (int i = 0; i < words.size(); i++) begin
      word_mem[addr+8*i] = words[i];
      word_err[addr+8*i] = (i == err_index);
    end
    for (int i = words.size(); i < DESC_WORDS; i++) begin
      word_mem[addr+8*i] = {$urandom, $urandom};
      word_err[addr+8*i] = (i == err_index);
    end
    w0             = mdesc_w0_t'(words[0]);
    cmd            = '0;
    cmd.kind       = logic_kind ? KIND_LOGIC : KIND_MEMORY;
    cmd.desc_addr  = addr;
    cmd.target_div = DIV_W'(target_div);
    cmd.mode       = toggle_mode_e'($urandom_range(0, 3));
    cmd.launch     = logic_kind ? LAUNCH_LOC : launch_e'($urandom_range(0, 1));
    cmd.part       = PART_W'(p);
    cur[p].desc       = '0;
    cur[p].cmd        = cmd;
    cur[p].seed_words = 0;
    cur[p].mask_beats = 0;
    cur[p].exp_words  = 0;
    cur[p].memory     = !logic_kind;
    cur[p].mcount     = int'(w0.count);
    granted[p]        = 1'b0;
    mdesc[p]          = words;
    admit_q.push_back(cmd);
  endfunction

  // ===========================================================================
  // Memory results
  // ===========================================================================

  // A result as the engine sends it: PART, KIND and TAG 0, reserved fields 0
  function automatic lhs_mem_record_t random_result(int index, int id, mem_outcome_e outcome);
    lhs_mem_record_t r;
    r                 = '0;
    r.index           = 4'(index);
    r.id              = 4'(id);
    r.outcome         = outcome;
    r.repair          = lhs_repair_t'({$urandom, $urandom});
    r.bad_spares      = 4'($urandom);
    r.reruns          = 3'($urandom);
    if (outcome != MEM_PASS) begin
      r.fail_count      = 16'($urandom_range(1, 65535));
      r.fail_addr       = 16'($urandom);
      r.fail_element    = 3'($urandom);
      r.fail_op         = 3'($urandom);
      r.fail_background = background_e'($urandom);
      r.fail_bits       = {$urandom, $urandom} | 64'd1;
    end
    return r;
  endfunction

  function automatic mem_outcome_e random_outcome(int pass_pct);
    if ($urandom_range(0, 99) < pass_pct) begin
      return $urandom_range(0, 1) ? MEM_PASS : MEM_REPAIRED;
    end
    return $urandom_range(0, 1) ? MEM_UNREPAIRABLE : MEM_FAIL;
  endfunction

  function automatic logic [63:0] repair_payload(int index);
    repair_msg_t m;
    m       = '0;
    m.index = 4'(index);
    m.word  = lhs_repair_t'({$urandom, $urandom});
    return 64'(m);
  endfunction

  // The engine finishes memory k: sometimes a REPAIR first, then the result
  task automatic mem_test_memory(int p, int k, int pass_pct, bit with_repair);
    if (with_repair) begin
      eng[p].push(UP_REPAIR, eng[p].live_tag, repair_payload(k));
    end
    eng[p].mem_queue(256'(random_result(k, $urandom_range(0, 15), random_outcome(pass_pct))));
  endtask

  // ===========================================================================
  // Expected records
  // ===========================================================================

  // Results and REPAIR words that reached the session table, in the order
  // the engine sent them. A REPAIR stays unverified until the last word of a
  // result of its index, so a result cut short leaves it.
  typedef struct {
    lhs_mem_record_t results[$];
    bit              unverified_valid;
    repair_msg_t     unverified;
  } mem_seen_t;

  function automatic void mem_seen(int p, ref lhs_mem_record_t results[$], ref bit unv_valid,
                                   ref repair_msg_t unv);
    logic [255:0]    r;
    lhs_mem_record_t whole;
    int              beat;
    results.delete();
    unv_valid = 1'b0;
    unv       = '0;
    beat      = 0;
    r         = '0;
    for (int i = cur[p].sent_base; i < eng[p].sent_log.size(); i++) begin
      lhs_msg_t msg = eng[p].sent_log[i];
      if (msg.tag != cur[p].tag) continue;
      if (msg.kind == 4'(UP_REPAIR)) begin
        unv_valid = 1'b1;
        unv       = repair_msg_t'(msg.payload);
      end else begin
        r[64*beat+:64] = msg.payload;
        beat++;
        if (beat == RECORD_BEATS) begin
          whole = lhs_mem_record_t'(r);
          if (unv_valid && whole.index == unv.index) begin
            unv_valid = 1'b0;
          end
          results.push_back(whole);
          beat = 0;
          r    = '0;
        end
      end
    end
  endfunction

  function automatic lhs_record_t expected_mem_record(int p, lhs_mem_record_t r);
    r.part = PART_W'(p);
    r.kind = KIND_MEMORY;
    r.tag  = cur[p].tag;
    return lhs_record_t'(r);
  endfunction

  // The session record from the results written. With DONE (done set) the
  // status is PASS unless a memory is UNREPAIRABLE or FAIL, and beat 1 is
  // the RESULT word.
  function automatic lhs_record_t expected_mem_sess(int p, status_e status, bit done,
                                                    lhs_mem_record_t results[$], bit unv_valid,
                                                    repair_msg_t unv, logic [63:0] result_word);
    lhs_mem_sess_record_t s;
    s = '0;
    if (done) begin
      status = STATUS_PASS;
    end
    foreach (results[i]) begin
      s.tested++;
      unique case (results[i].outcome)
        MEM_REPAIRED:     s.repaired++;
        MEM_UNREPAIRABLE: s.unrepairable++;
        MEM_FAIL:         s.failed++;
        default: begin
        end
      endcase
      if (results[i].outcome != MEM_PASS && !s.not_pass_valid) begin
        s.not_pass_valid = 1'b1;
        s.first_not_pass = results[i].index;
      end
      if (done && (results[i].outcome == MEM_UNREPAIRABLE || results[i].outcome == MEM_FAIL)) begin
        status = STATUS_FAIL;
      end
    end
    s.part   = PART_W'(p);
    s.kind   = KIND_MEMORY;
    s.status = status;
    s.tag    = cur[p].tag;
    s.pass   = (status == STATUS_PASS);
    if (status == STATUS_PASS || status == STATUS_FAIL) begin
      {s.stalls, s.throttles, s.cycles} = result_word;
    end
    if (unv_valid) begin
      s.unverified_valid = 1'b1;
      s.unverified_index = unv.index;
      s.unverified       = unv.word;
    end
    s.written = s.tested;
    return lhs_record_t'(s);
  endfunction

  // A memory session ended before START: its session record alone
  function automatic lhs_record_t expected_mem_end(int p, status_e status);
    lhs_mem_sess_record_t s;
    s        = '0;
    s.part   = PART_W'(p);
    s.kind   = KIND_MEMORY;
    s.status = status;
    s.tag    = cur[p].tag;
    return lhs_record_t'(s);
  endfunction

  // Every record of the session against the model: memory records in memory
  // order, then the session record, and one credit per memory record while
  // the link stayed up
  task automatic check_mem_records(int p, status_e status, bit done, bit link_kept = 1'b1);
    lhs_mem_record_t results[$];
    bit              unv_valid;
    repair_msg_t     unv;
    int              kinds;
    wait_record(p, cur[p].rec_base + 1);
    mem_seen(p, results, unv_valid, unv);
    check(mrec_log[p].size() - cur[p].mrec_base == results.size(),
          $sformatf("partition %0d: %0d memory records for %0d results", p,
                    mrec_log[p].size() - cur[p].mrec_base, results.size()));
    foreach (results[i]) begin
      if (cur[p].mrec_base + i < mrec_log[p].size()) begin
        check(mrec_log[p][cur[p].mrec_base+i] == expected_mem_record(p, results[i]),
              $sformatf("partition %0d: memory record %0d %h, expected %h", p, i,
                        mrec_log[p][cur[p].mrec_base+i], expected_mem_record(p, results[i])));
      end
    end
    kinds = rec_kinds[p].size() - cur[p].kinds_base;
    check(kinds == results.size() + 1, $sformatf("partition %0d: %0d records", p, kinds));
    for (int i = 0; i < kinds; i++) begin
      check(rec_kinds[p][cur[p].kinds_base+i] == (i < kinds - 1),
            $sformatf("partition %0d: record %0d out of order", p, i));
    end
    if (rec_log[p].size() > cur[p].rec_base) begin
      check(rec_log[p][cur[p].rec_base] == expected_mem_sess(p, status, done, results, unv_valid,
                                                             unv, eng[p].mem_result_word),
            $sformatf("partition %0d: session record %h, expected %h", p,
                      rec_log[p][cur[p].rec_base],
                      expected_mem_sess(p, status, done, results, unv_valid, unv,
                                        eng[p].mem_result_word)));
    end
    if (link_kept) begin
      `SESS_WAIT(part_status_o[p].row == ROW_IDLE, "row never left RECORD")
      cycles(30);
      check(eng[p].mem_creds == results.size(),
            $sformatf("partition %0d: %0d credits for %0d memory records", p, eng[p].mem_creds,
                      results.size()));
    end
  endtask

  // CONFIG words are the descriptor's words in order, START follows the last
  // with KIND set, and nothing else reached the engine before START
  function automatic void check_mem_start(int p);
    int  cfg = 0;
    bit  started = 1'b0;
    for (int i = cur[p].rx_base; i < eng[p].rx.size(); i++) begin
      lhs_msg_t msg = eng[p].rx[i];
      if (msg.tag != cur[p].tag) continue;
      unique case (dn_kind_e'(msg.kind))
        DN_CONFIG: begin
          check(!started && cfg < mdesc[p].size(), $sformatf("partition %0d: CONFIG out of place", p));
          if (cfg < mdesc[p].size()) begin
            check(msg.payload == mdesc[p][cfg], $sformatf("partition %0d: CONFIG word %0d", p, cfg));
          end
          cfg++;
        end
        DN_START: begin
          check(!started, $sformatf("partition %0d: second START", p));
          check(cfg == mdesc[p].size(),
                $sformatf("partition %0d: START after %0d of %0d CONFIG words", p, cfg, mdesc[p].size()));
          check(msg.payload == {56'd0, 1'b1, cur[p].cmd.target_div, cur[p].cmd.mode},
                $sformatf("partition %0d: START payload %h", p, msg.payload));
          started = 1'b1;
        end
        DN_SET_RATE, DN_MEM_CRED: begin
          check(started, $sformatf("partition %0d: %0d before START", p, msg.kind));
        end
        default: begin
          check(1'b0, $sformatf("partition %0d: message kind %0d in a memory session", p, msg.kind));
        end
      endcase
    end
    check(started, $sformatf("partition %0d: no START", p));
  endfunction

  // ===========================================================================
  // One memory session
  // ===========================================================================

  // Runs a memory session to DONE with n results, a REPAIR before some of
  // them, and checks every record and credit
  task automatic run_mem(int p, int count, int pass_pct = 70);
    tb_mdesc_t   d;
    logic [63:0] words[$];
    int          starts = stream_starts[p];
    int          e = ends[p];
    d = random_mdesc(count);
    mdesc_words(d, words);
    launch_mem(p, words, $urandom_range(DIV_MIN, DIV_MAX), -1, 1'b0, $urandom_range(0, 1));
    wait_until_granted(p);
    check_mem_start(p);
    for (int k = 0; k < count; k++) begin
      cycles($urandom_range(0, 40));
      mem_test_memory(p, k, pass_pct, $urandom_range(0, 2) == 0);
    end
    cycles($urandom_range(0, 20));
    eng[p].mem_finish({$urandom, $urandom});
    check_mem_records(p, STATUS_PASS, 1'b1);
    check(ends[p] == e + 1, $sformatf("partition %0d: end_o pulsed %0d times", p, ends[p] - e));
    check(stream_starts[p] == starts, $sformatf("partition %0d: a memory session started streams", p));
    check(part_status_o[p].kind == KIND_MEMORY, $sformatf("partition %0d: readback kind", p));
    check(!part_status_o[p].held, $sformatf("partition %0d: held after DONE", p));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Memory sessions of 1, 2, 15 and 16 memories and random counts beside
  // logic sessions, with the log slow
  task automatic test_mem_basic();
    int parts[6] = '{0, 5, 9, 14, 18, 23};
    int counts[4] = '{1, 2, 15, 16};
    fork
      begin
        foreach (parts[i]) begin
          automatic int p = parts[i];
          automatic int slot = i;
          fork
            begin
              for (int s = 0; s < 4; s++) begin
                if (slot == 5) begin
                  run_normal(p, good_desc(16), 1'($urandom));
                end else begin
                  run_mem(p, (slot < 4 && s == 0) ? counts[slot] : $urandom_range(1, 16));
                end
              end
            end
          join_none
        end
        for (int k = 0; k < 30; k++) begin
          cycles($urandom_range(50, 300));
          rec_ready_pct = $urandom_range(5, 100);
        end
        wait fork;
      end
    join
  endtask

  // START waits for the last entry word, while the words before it already
  // stand in the link, and a pause before START holds it further
  task automatic test_mem_start_hold();
    int          p = 7;
    tb_mdesc_t   d;
    logic [63:0] words[$];
    rate_msg_t   msg;
    d = random_mdesc(16);
    mdesc_words(d, words);
    hold_desc[p] = 1'b1;
    launch_mem(p, words, 5, -1, 1'b0, 1'b1);
    `SESS_WAIT(part_status_o[p].row == ROW_STARTING, "row never reached STARTING")
    `SESS_WAIT(count_rx(p, DN_CONFIG) >= 8, "first CONFIG words never reached the engine")
    cycles(300);
    check(count_rx(p, DN_CONFIG) == 8, $sformatf("%0d CONFIG words with the rest of the descriptor held",
                                                 count_rx(p, DN_CONFIG)));
    check(eng[p].starts == 0 && part_status_o[p].row == ROW_STARTING,
          "START sent before the last entry word");
    msg            = '0;
    msg.rate.pause = 1'b1;
    msg.seq        = 8'd0;
    rate_seq[p]    = 8'd1;
    rate_q[p].push_back(msg);
    cycles(10);
    check(part_status_o[p].paused, "row not paused");
    hold_desc[p] = 1'b0;
    `SESS_WAIT(count_rx(p, DN_CONFIG) == words.size(), "CONFIG words missing")
    cycles(300);
    check(eng[p].starts == 0, "START sent while paused");
    msg          = '0;
    msg.seq      = 8'd1;
    msg.rate.div = 5'd16;
    rate_seq[p]  = 8'd2;
    rate_q[p].push_back(msg);
    wait_until_granted(p);
    check_mem_start(p);
    for (int k = 0; k < 16; k++) begin
      mem_test_memory(p, k, 50, 1'b0);
    end
    eng[p].mem_finish({$urandom, $urandom});
    check_mem_records(p, STATUS_PASS, 1'b1);
  endtask

  // Each rule of MBS-6 broken once, in the first and in the last entry
  // word, in the header, and by a read error; and words past a short
  // descriptor that would fail are ignored
  task automatic mem_bad_case(int p, int variant, bit last_entry);
    tb_mdesc_t   d;
    logic [63:0] words[$];
    int          count;
    int          bad;
    int          recs = rec_log[p].size();
    int          bad_events = ev_bad_desc;
    int          err_index = -1;
    status_e     want = STATUS_BAD_DESCRIPTOR;
    bit          logic_kind = 1'b0;
    mdesc_entry_t e;
    lhs_repair_t  r;
    int           n;
    count = last_entry ? $urandom_range(3, 16) : $urandom_range(1, 16);
    n     = last_entry ? count - 1 : 0;
    d     = random_mdesc(count);
    e     = d.entry[n];
    r     = d.prior[n];
    bad   = 4 + 2 * n;
    unique case (variant)
      0:  e.addr_bits = '0;
      1:  e.addr_bits = 5'($urandom_range(17, 31));
      2:  e.width = '0;
      3:  e.width = 7'($urandom_range(65, 127));
      4:  begin e.addr_bits = 5'd1; e.col_mux_log2 = 2'($urandom_range(2, 3)); end
      5:  e.spare_rows = 2'd3;
      6:  e.spare_ios = 2'd3;
      7:  e.latency = '0;
      8:  e.latency = 3'($urandom_range(5, 7));
      9:  begin
        logic [63:0] w = 64'(e);
        int reserved_bits[$] = '{4, 7, 13, 15, 23, 26, 27, 30, 31, 34, 35, 39, 47, 63};
        w[reserved_bits[$urandom_range(0, reserved_bits.size() - 1)]] = 1'b1;
        e = mdesc_entry_t'(w);
      end
      10: begin e.spare_rows = 2'd0; r.row[0].valid = 1'b1; r.row[0].row = '0; bad++; end
      11: begin e.spare_rows = 2'd1; r.row[1].valid = 1'b1; r.row[1].row = '0; bad++; end
      12: begin
        e.addr_bits = 5'($urandom_range(2, 15)); e.col_mux_log2 = 2'd1; e.spare_rows = 2'd2;
        r.row[1].valid = 1'b1; r.row[1].row = 16'(1 << (int'(e.addr_bits) - 1)); bad++;
      end
      13: begin e.spare_ios = 2'd1; r.io[1].valid = 1'b1; r.io[1].bit_index = '0; bad++; end
      14: begin
        e.width = 7'($urandom_range(1, 63)); e.spare_ios = 2'd2;
        r.io[0].valid = 1'b1; r.io[0].bit_index = 6'($urandom_range(int'(e.width), 63)); bad++;
      end
      15: begin r.row[0].valid = 1'b0; r.row[0].row = 16'($urandom_range(1, 65535)); bad++; end
      16: begin r.io[1].valid = 1'b0; r.io[1].bit_index = 6'($urandom_range(1, 63)); bad++; end
      17: bad++;
      18: begin err_index = bad + $urandom_range(0, 1); want = STATUS_AXI_ERROR; bad = err_index; end
      19: begin
        e.spare_rows = 2'd2;
        r.row[0].valid = 1'b1;
        r.row[0].row   = 16'($urandom_range(0, (1 << (int'(e.addr_bits) - int'(e.col_mux_log2))) - 1));
        r.row[1]       = r.row[0];
        bad++;
      end
      20: begin
        e.spare_ios = 2'd2;
        r.io[0].valid     = 1'b1;
        r.io[0].bit_index = 6'($urandom_range(0, int'(e.width) - 1));
        r.io[1]           = r.io[0];
        bad++;
      end
      default: ;
    endcase
    d.entry[n] = e;
    d.prior[n] = r;
    mdesc_words(d, words);
    if (variant == 17) begin
      words[bad][48+$urandom_range(0, 15)] = 1'b1;
    end
    launch_mem(p, words, 8, err_index, logic_kind, 1'b1);
    wait_record(p, recs + 1);
    check(rec_log[p][recs] == expected_mem_end(p, want),
          $sformatf("variant %0d entry %0d: record %h", variant, n, rec_log[p][recs]));
    check(count_rx(p, DN_START) == 0 && count_rx(p, DN_SET_RATE) == 0,
          $sformatf("variant %0d entry %0d: the engine was started", variant, n));
    check(count_rx(p, DN_CONFIG) <= bad,
          $sformatf("variant %0d entry %0d: %0d CONFIG words for a failure in word %0d", variant, n,
                    count_rx(p, DN_CONFIG), bad));
    begin
      automatic int cfg = 0;
      for (int i = cur[p].rx_base; i < eng[p].rx.size(); i++) begin
        if (eng[p].rx[i].kind == 4'(DN_CONFIG) && eng[p].rx[i].tag == cur[p].tag) begin
          check(cfg < bad && eng[p].rx[i].payload == words[cfg], "CONFIG word that did not pass");
          cfg++;
        end
      end
    end
    if (want == STATUS_BAD_DESCRIPTOR) begin
      check(ev_bad_desc == bad_events + 1, "bad descriptor event");
    end
    check(mrec_log[p].size() == cur[p].mrec_base, "memory record of a session that never started");
    wait_idle(p);
    check(!part_status_o[p].held, "partition held after a bad descriptor");
  endtask

  // Header words broken: magic both ways, count, elements, backgrounds,
  // reserved bits, March elements and word 3
  task automatic mem_bad_header(int p, int variant);
    tb_mdesc_t   d;
    logic [63:0] words[$];
    mdesc_w0_t   w0;
    mdesc_march_t m;
    int          recs = rec_log[p].size();
    int          bad = 0;
    int          i;
    bit          logic_kind = 1'b0;
    d = random_mdesc($urandom_range(1, 16));
    if (variant >= 8 && variant <= 11) begin
      d.elements = $urandom_range(1, 7);
      for (int e = 0; e < MARCH_MAX; e++) begin
        d.elem[e] = (e < d.elements) ? random_elem() : '0;
      end
    end
    mdesc_words(d, words);
    w0 = mdesc_w0_t'(words[0]);
    i  = $urandom_range(0, d.elements - 1);
    unique case (variant)
      0:  w0.magic = MDESC_MAGIC ^ 16'($urandom_range(1, 65535));
      1:  w0.magic = DESC_MAGIC;
      2:  w0.count = '0;
      3:  w0.count = MEM_COUNT_W'($urandom_range(17, 31));
      4:  w0.elements = '0;
      5:  w0.elements = 4'($urandom_range(9, 15));
      6:  w0.backgrounds = '0;
      7:  begin
        int reserved_bits[$] = '{16, 19, 27, 36, 40, 50, 63};
        logic [63:0] w = 64'(w0);
        w[reserved_bits[$urandom_range(0, reserved_bits.size() - 1)]] = 1'b1;
        w0 = mdesc_w0_t'(w);
      end
      8:  begin d.elem[i].count = '0; bad = 1 + i / 4; end
      9:  begin d.elem[i].count = 3'd7; bad = 1 + i / 4; end
      10: begin
        d.elem[i].count = 3'($urandom_range(1, 5));
        d.elem[i].op[$urandom_range(int'(d.elem[i].count), 5)] = march_op_t'($urandom_range(1, 3));
        bad = 1 + i / 4;
      end
      11: begin
        i = $urandom_range(d.elements, MARCH_MAX - 1);
        d.elem[i] = random_elem();
        bad = 1 + i / 4;
      end
      12: bad = 3;
      13: logic_kind = 1'b1;
      default: ;
    endcase
    if (variant >= 8 && variant <= 11) begin
      mdesc_words(d, words);
      w0 = mdesc_w0_t'(words[0]);
    end
    words[0] = 64'(w0);
    if (variant == 12) begin
      words[3][$urandom_range(0, 63)] = 1'b1;
    end
    launch_mem(p, words, 8, -1, logic_kind, 1'b0);
    wait_record(p, recs + 1);
    if (logic_kind) begin
      check(rec_log[p][recs] == expected_end_record(p, STATUS_BAD_DESCRIPTOR),
            $sformatf("logic command with a memory descriptor: record %h", rec_log[p][recs]));
    end else begin
      check(rec_log[p][recs] == expected_mem_end(p, STATUS_BAD_DESCRIPTOR),
            $sformatf("header variant %0d: record %h", variant, rec_log[p][recs]));
    end
    check(count_rx(p, DN_START) == 0 && count_rx(p, DN_CONFIG) <= bad,
          $sformatf("header variant %0d: %0d CONFIG words, START %0d", variant,
                    count_rx(p, DN_CONFIG), count_rx(p, DN_START)));
    wait_idle(p);
  endtask

  // Prior words close to the pair rule of MBS-6 that must pass: an equal
  // row or bit in an entry that is not valid, rows or bits one apart, and
  // a row entry and an IO entry of one value
  task automatic mem_prior_pair_passes(int p, int variant);
    tb_mdesc_t   d;
    logic [63:0] words[$];
    int          rows;
    int          value;
    int          recs = rec_log[p].size();
    d = random_mdesc(1);
    d.entry[0].addr_bits    = 5'($urandom_range(2, 16));
    d.entry[0].col_mux_log2 = 2'($urandom_range(0, 1));
    d.entry[0].width        = 7'($urandom_range(2, 64));
    d.entry[0].spare_rows   = 2'd2;
    d.entry[0].spare_ios    = 2'd2;
    rows  = 1 << (int'(d.entry[0].addr_bits) - int'(d.entry[0].col_mux_log2));
    value = $urandom_range(0, ((rows < int'(d.entry[0].width)) ? rows : int'(d.entry[0].width)) - 2);
    d.prior[0] = '0;
    unique case (variant)
      0: begin
        d.prior[0].row[0] = '{valid: 1'b1, row: 16'd0};
        d.prior[0].io[0]  = '{valid: 1'b1, bit_index: 6'd0};
      end
      1: begin
        d.prior[0].row[1] = '{valid: 1'b1, row: 16'd0};
        d.prior[0].io[1]  = '{valid: 1'b1, bit_index: 6'd0};
      end
      2: begin
        d.prior[0].row[0] = '{valid: 1'b1, row: 16'(value)};
        d.prior[0].row[1] = '{valid: 1'b1, row: 16'(value + 1)};
      end
      3: begin
        d.prior[0].io[0] = '{valid: 1'b1, bit_index: 6'(value + 1)};
        d.prior[0].io[1] = '{valid: 1'b1, bit_index: 6'(value)};
      end
      4: begin
        d.prior[0].row[0] = '{valid: 1'b1, row: 16'(value)};
        d.prior[0].io[0]  = '{valid: 1'b1, bit_index: 6'(value)};
        d.prior[0].row[1] = '{valid: 1'b1, row: 16'(value + 1)};
        d.prior[0].io[1]  = '{valid: 1'b1, bit_index: 6'(value + 1)};
      end
      default: begin
        d.prior[0].row[0] = '{valid: 1'b1, row: 16'(rows - 1)};
        d.prior[0].row[1] = '{valid: 1'b1, row: 16'(rows - 2)};
        d.prior[0].io[0]  = '{valid: 1'b1, bit_index: 6'(int'(d.entry[0].width) - 1)};
        d.prior[0].io[1]  = '{valid: 1'b1, bit_index: 6'(int'(d.entry[0].width) - 2)};
      end
    endcase
    mdesc_words(d, words);
    launch_mem(p, words, 8, -1);
    wait_until_granted(p);
    check_mem_start(p);
    check(count_rx(p, DN_START) == 1, $sformatf("pair variant %0d: no START", variant));
    mem_test_memory(p, 0, 100, 1'b0);
    eng[p].mem_finish({$urandom, $urandom});
    check_mem_records(p, STATUS_PASS, 1'b1);
    check(rec_log[p].size() > recs, $sformatf("pair variant %0d: no record", variant));
    wait_idle(p);
  endtask

  task automatic test_mem_bad_desc();
    int p = 17;
    for (int v = 0; v <= 20; v++) begin
      mem_bad_case(p, v, 1'b0);
      mem_bad_case(p, v, 1'b1);
    end
    for (int v = 0; v <= 5; v++) begin
      mem_prior_pair_passes(p, v);
    end
    for (int v = 0; v <= 13; v++) begin
      mem_bad_header(p, v);
    end

    // Largest fields pass, and junk past a descriptor of one memory, with a
    // read error on it, is ignored
    begin
      tb_mdesc_t   d;
      logic [63:0] words[$];
      d = random_mdesc(1);
      d.elements = MARCH_MAX;
      for (int e = 0; e < MARCH_MAX; e++) begin
        d.elem[e] = random_elem();
      end
      d.entry[0].addr_bits    = 5'd16;
      d.entry[0].col_mux_log2 = 2'd3;
      d.entry[0].width        = 7'd64;
      d.entry[0].spare_rows   = 2'd2;
      d.entry[0].spare_ios    = 2'd2;
      d.entry[0].latency      = 3'd4;
      d.prior[0]              = '0;
      d.prior[0].row[1]       = '{valid: 1'b1, row: 16'h1FFF};
      d.prior[0].io[1]        = '{valid: 1'b1, bit_index: 6'd63};
      mdesc_words(d, words);
      launch_mem(p, words, 8, 7);
      wait_until_granted(p);
      check_mem_start(p);
      mem_test_memory(p, 0, 100, 1'b1);
      eng[p].mem_finish({$urandom, $urandom});
      check_mem_records(p, STATUS_PASS, 1'b1);
    end
  endtask

  // The log is held: one result fills the slot, the engine keeps the rest
  // queued, DONE still releases the tokens, and the up FIFO keeps draining
  task automatic test_mem_slot();
    int          p = 12;
    tb_mdesc_t   d;
    logic [63:0] words[$];
    int          e = ends[p];
    int          dones;
    d = random_mdesc(6);
    mdesc_words(d, words);
    launch_mem(p, words, 4);
    wait_until_granted(p);
    rec_block = 1'b1;
    for (int k = 0; k < 6; k++) begin
      mem_test_memory(p, k, 50, k == 5);
    end
    cycles(200);
    check(eng[p].mem_sent == 1 && eng[p].mem_pend.size() == 5,
          $sformatf("%0d results sent with the log held", eng[p].mem_sent));
    check(rec_valid_o && rec_memory_o, "memory record not offered");

    // Confirmations and status still pass while the slot is full
    dones = rate_dones[p];
    for (int r = 0; r < 6; r++) begin
      rate_msg_t msg;
      msg          = '0;
      msg.seq      = rate_seq[p];
      rate_seq[p]  = rate_seq[p] + 1'b1;
      msg.rate.div = DIV_W'($urandom_range(DIV_MIN, DIV_MAX));
      rate_q[p].push_back(msg);
      cycles(20);
    end
    for (int r = 0; r < 12; r++) begin
      eng[p].send_iso(ISO_READY);
    end
    cycles(100);
    check(rate_dones[p] == dones + 6, "rate confirmations held behind the full slot");
    check(eng[p].up_q.size() == 0, "up FIFO not drained while the log was held");

    eng[p].mem_finish({$urandom, $urandom});
    `SESS_WAIT(ends[p] == e + 1, "DONE did not end the session while the log was held")
    check(part_status_o[p].row == ROW_RECORD && !active_o[p], "row not in RECORD after DONE");
    cycles(200);
    check(rec_log[p].size() == 0 && eng[p].mem_sent == 1, "records moved while the log was held");
    rec_block = 1'b0;
    check_mem_records(p, STATUS_PASS, 1'b1);
  endtask

  // The link falls in RECORD with the log held: the held result and the
  // session record are written with ENGINE_RESET; and a fall in RUNNING with
  // a repair word loaded reports it unverified
  task automatic test_mem_link_loss();
    int          p = 3;
    tb_mdesc_t   d;
    logic [63:0] words[$];
    int          resets = ev_engine_reset;
    d = random_mdesc(5);
    mdesc_words(d, words);
    launch_mem(p, words, 6);
    wait_until_granted(p);
    for (int k = 0; k < 5; k++) begin
      mem_test_memory(p, k, 60, k == 4);
    end
    eng[p].mem_finish({$urandom, $urandom});
    `SESS_WAIT(mrec_log[p].size() == cur[p].mrec_base + 2, "first records never written")
    rec_block = 1'b1;
    `SESS_WAIT(eng[p].mem_sent == 3 && eng[p].up_q.size() == 0, "third result never sent")
    cycles(60);
    check(part_status_o[p].row == ROW_RECORD, "row left RECORD with results outstanding");
    eng_rst_n[p] = 1'b0;
    cycles(4);
    eng_rst_n[p] = 1'b1;
    cycles(20);
    rec_block = 1'b0;
    check_mem_records(p, STATUS_ENGINE_RESET, 1'b0, 1'b0);
    check(mrec_log[p].size() - cur[p].mrec_base == 3, "held result not written after the link fell");
    check(ev_engine_reset == resets + 1, "engine reset event");
    cycles(200);
    if (part_status_o[p].held) begin
      release_held(p);
    end
    wait_idle(p);

    // Fall while testing, a repair word sent for a memory without result
    d = random_mdesc(4);
    mdesc_words(d, words);
    launch_mem(p, words, 6);
    wait_until_granted(p);
    mem_test_memory(p, 0, 60, 1'b1);
    mem_test_memory(p, 1, 60, 1'b0);
    eng[p].push(UP_REPAIR, eng[p].live_tag, repair_payload(2));
    `SESS_WAIT(eng[p].mem_sent == 2 && eng[p].up_q.size() == 0, "results never sent")
    cycles(60);
    eng_rst_n[p] = 1'b0;
    cycles(4);
    eng_rst_n[p] = 1'b1;
    check_mem_records(p, STATUS_ENGINE_RESET, 1'b0, 1'b0);
    check(rec_log[p][$][64*2+52], "repair word of a memory without result not reported");
    cycles(200);
    check(part_status_o[p].held, "partition not held after its engine reset");
    release_held(p);
    wait_idle(p);
  endtask

  // The link falls with part of a result in: the result is dropped and the
  // repair word of its memory stays reported
  task automatic test_mem_partial_unverified();
    int                   p = 7;
    tb_mdesc_t            d;
    logic [63:0]          words[$];
    lhs_mem_record_t      r;
    repair_msg_t          repair;
    lhs_mem_sess_record_t s;
    int                   beats = $urandom_range(1, RECORD_BEATS - 1);
    d = random_mdesc(3);
    mdesc_words(d, words);
    launch_mem(p, words, 6);
    wait_until_granted(p);
    repair = repair_msg_t'(repair_payload(0));
    r      = random_result(0, 5, MEM_REPAIRED);
    eng[p].push(UP_REPAIR, eng[p].live_tag, 64'(repair));
    for (int i = 0; i < beats; i++) begin
      eng[p].push(UP_MEM_RESULT, eng[p].live_tag, r[64*i+:64]);
    end
    `SESS_WAIT(eng[p].up_q.size() == 0, "result words never sent")
    cycles(60);
    eng_rst_n[p] = 1'b0;
    cycles(4);
    eng_rst_n[p] = 1'b1;
    check_mem_records(p, STATUS_ENGINE_RESET, 1'b0, 1'b0);
    s = lhs_mem_sess_record_t'(rec_log[p][cur[p].rec_base]);
    check(s.unverified_valid && s.unverified_index == '0 && s.unverified == repair.word,
          $sformatf("repair word lost with %0d words of its result", beats));
    cycles(200);
    check(part_status_o[p].held, "partition not held after its engine reset");
    release_held(p);
    wait_idle(p);
  endtask

  // The link falls in RECORD once every result has arrived, the last still
  // in the slot behind the held log: the session keeps the status of DONE.
  // A fall with the last result cut short still ends in ENGINE_RESET.
  task automatic test_mem_late_link_loss();
    int              p = 9;
    tb_mdesc_t       d;
    logic [63:0]     words[$];
    lhs_mem_record_t r;
    int              resets = ev_engine_reset;
    d = random_mdesc(2);
    mdesc_words(d, words);
    launch_mem(p, words, 6);
    wait_until_granted(p);
    mem_test_memory(p, 0, 60, 1'b0);
    mem_test_memory(p, 1, 60, 1'b1);
    eng[p].mem_finish({$urandom, $urandom});
    `SESS_WAIT(mrec_log[p].size() == cur[p].mrec_base + 1, "first record never written")
    rec_block = 1'b1;
    `SESS_WAIT(eng[p].mem_sent == 2 && eng[p].up_q.size() == 0, "second result never sent")
    cycles(60);
    check(part_status_o[p].row == ROW_RECORD && rec_valid_o && rec_memory_o,
          "second result not held in the slot");
    eng_rst_n[p] = 1'b0;
    cycles(4);
    eng_rst_n[p] = 1'b1;
    cycles(20);
    rec_block = 1'b0;
    check_mem_records(p, STATUS_PASS, 1'b1, 1'b0);
    check(ev_engine_reset == resets, "engine reset event after every result arrived");
    cycles(200);
    check(!part_status_o[p].held, "partition held after DONE");
    wait_idle(p);

    // Last result cut short
    d = random_mdesc(2);
    mdesc_words(d, words);
    launch_mem(p, words, 6);
    wait_until_granted(p);
    mem_test_memory(p, 0, 60, 1'b0);
    eng[p].mem_total++;
    eng[p].mem_finish({$urandom, $urandom});
    `SESS_WAIT(mrec_log[p].size() == cur[p].mrec_base + 1, "first record never written")
    r = random_result(1, 3, MEM_PASS);
    for (int i = 0; i < RECORD_BEATS - 1; i++) begin
      eng[p].push(UP_MEM_RESULT, eng[p].live_tag, r[64*i+:64]);
    end
    `SESS_WAIT(eng[p].up_q.size() == 0, "result words never sent")
    cycles(60);
    check(part_status_o[p].row == ROW_RECORD, "row left RECORD with a result cut short");
    eng_rst_n[p] = 1'b0;
    cycles(4);
    eng_rst_n[p] = 1'b1;
    check_mem_records(p, STATUS_ENGINE_RESET, 1'b0, 1'b0);
    check(ev_engine_reset == resets + 1, "engine reset event");
    cycles(200);
    wait_idle(p);
  endtask

  // Software abort while testing: the results queued follow ABORTED, and a
  // repair word not yet verified is reported
  task automatic test_mem_abort();
    int          p = 20;
    tb_mdesc_t   d;
    logic [63:0] words[$];
    d = random_mdesc(8);
    mdesc_words(d, words);
    launch_mem(p, words, 9);
    wait_until_granted(p);
    rec_block = 1'b1;
    for (int k = 0; k < 4; k++) begin
      mem_test_memory(p, k, 50, 1'b0);
    end
    eng[p].push(UP_REPAIR, eng[p].live_tag, repair_payload(4));
    cycles(100);
    pulse_abort(p);
    `SESS_WAIT(eng[p].outcome == OUT_ABORTED, "engine never aborted")
    cycles(100);
    check(part_status_o[p].row == ROW_RECORD, "row left RECORD with results queued");
    rec_block = 1'b0;
    check_mem_records(p, STATUS_SOFTWARE_ABORT, 1'b0, 1'b0);
    check(rec_log[p][$][64*2+52], "unverified repair word not reported");
    check(part_status_o[p].held, "aborted partition not held");
    release_held(p);
    wait_idle(p);

    // Abort before START: the descriptor is held, and only the session
    // record is written
    d = random_mdesc(12);
    mdesc_words(d, words);
    hold_desc[p] = 1'b1;
    launch_mem(p, words, 9);
    `SESS_WAIT(part_status_o[p].row == ROW_STARTING, "row never reached STARTING")
    `SESS_WAIT(count_rx(p, DN_CONFIG) >= 4, "no CONFIG word")
    pulse_abort(p);
    wait_record(p, rec_log[p].size() + 1);
    check(rec_log[p][$] == expected_mem_end(p, STATUS_SOFTWARE_ABORT), "abort before START record");
    check(count_rx(p, DN_START) == 0 && !part_status_o[p].held, "engine touched by an early abort");
    hold_desc[p] = 1'b0;
    wait_idle(p);
  endtask

  // Memory and logic sessions on eight partitions at once: completions,
  // aborts, engine resets and bad descriptors, with the log slow
  task automatic random_mem_sessions(int p, int count);
    for (int k = 0; k < count; k++) begin
      automatic int          action = $urandom_range(0, 99);
      automatic int          recs = rec_log[p].size();
      automatic tb_mdesc_t   d = random_mdesc($urandom_range(1, 16));
      automatic logic [63:0] words[$];
      automatic int          n = d.count;
      eng[p].outcome = OUT_NONE;
      if (action < 20) begin
        run_normal(p, good_desc(8), 1'($urandom));
        continue;
      end
      mdesc_words(d, words);
      if (action < 28) begin
        words[4 + 2 * $urandom_range(0, n - 1)][22:16] = '0;
        launch_mem(p, words, 10);
        wait_record(p, recs + 1);
        check(rec_log[p][recs] == expected_mem_end(p, STATUS_BAD_DESCRIPTOR),
              $sformatf("partition %0d: bad memory descriptor record %h", p, rec_log[p][recs]));
        wait_idle(p);
        continue;
      end
      launch_mem(p, words, $urandom_range(DIV_MIN, DIV_MAX), -1, 1'b0, $urandom_range(0, 1));
      wait_until_granted(p);
      for (int m = 0; m < n; m++) begin
        cycles($urandom_range(0, 20));
        mem_test_memory(p, m, 60, $urandom_range(0, 3) == 0);
      end
      if (action < 70) begin
        eng[p].mem_finish({$urandom, $urandom});
        check_mem_records(p, STATUS_PASS, 1'b1);
      end else if (action < 85) begin
        cycles($urandom_range(0, 60));
        pulse_abort(p);
        wait_record(p, recs + 1);
        if (eng[p].outcome == OUT_ABORTED) begin
          check_mem_records(p, STATUS_SOFTWARE_ABORT, 1'b0);
          release_held(p);
        end
      end else begin
        // The reset waits until every message the engine sent has crossed
        eng[p].mem_hold = 1'b1;
        `SESS_WAIT(eng[p].up_q.size() == 0, "engine messages never left")
        cycles(40);
        eng_rst_n[p] = 1'b0;
        cycles($urandom_range(1, 6));
        eng_rst_n[p] = 1'b1;
        eng[p].mem_hold = 1'b0;
        check_mem_records(p, STATUS_ENGINE_RESET, 1'b0, 1'b0);
        cycles(200);
        release_held(p);
      end
      wait_idle(p);
      check(!part_status_o[p].held, $sformatf("partition %0d: held after the session", p));
    end
  endtask

  task automatic test_mem_random();
    int parts[8] = '{1, 4, 8, 10, 13, 16, 19, 22};
    fork
      begin
        foreach (parts[i]) begin
          automatic int p = parts[i];
          fork
            random_mem_sessions(p, 8);
          join_none
        end
        for (int k = 0; k < 40; k++) begin
          cycles($urandom_range(50, 400));
          rec_ready_pct  = $urandom_range(5, 100);
          desc_ready_pct = $urandom_range(10, 100);
          desc_give_pct  = $urandom_range(20, 100);
        end
        wait fork;
      end
    join
  endtask

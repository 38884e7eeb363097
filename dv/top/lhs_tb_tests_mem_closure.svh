// =============================================================================
// lhs_tb_tests_mem_closure.svh
// Memory BIST resets, record hold-back and PRIOR checks
// =============================================================================

class lhs_test_mem_closure extends lhs_test_mem;

  localparam int unsigned UNV_PART   = 14;
  localparam int unsigned FALL_PART  = 15;
  localparam int unsigned PAIR_PART  = 16;
  localparam int unsigned UNV_POINTS = 13;

  // A pass whose last operation came more than this many cycles before the
  // abort has its reads compared (MBS-15), so it has ended
  localparam int unsigned VERIFY_SETTLE_CYCLES = 13;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    case (name)
      "mem_unverified": run_unverified();
      "mem_fall_central": run_fall(1'b1);
      "mem_fall_engine": run_fall(1'b0);
      "mem_prior_pairs": run_prior_pairs();
      default: tb_error($sformatf("no memory closure test %s", name));
    endcase
  endtask

  // ===========================================================================
  // Central reset after the session table has lost the row
  // ===========================================================================

  // Software's view after a central reset, as run_reset keeps it: the
  // records of the lost sessions are not expected, the ring and the tags
  // start again and the registers are programmed anew.
  task central_reset_restart(lhs_session lost[$]);
    logic [31:0] v;
    bit          err;
    foreach (lost[i]) begin
      lost[i].exp_record = 1'b0;
    end
    env.central_reset(8);
    env.apb.read(lhs_env::R_ID, v, err);
    tb_check(!err && v === lhs_env::ID_VALUE,
             $sformatf("REG-2: first access after a central reset read ID %h with error %0d", v, err));
    foreach (lost[i]) begin
      env.sb.pending[lost[i].part].delete();
      if (env.parts[lost[i].part].cur_sess == lost[i]) begin
        env.parts[lost[i].part].cur_sess = null;
      end
    end
    env.ring_tail = 0;
    foreach (env.sb.last_tag[p]) begin
      env.sb.last_tag[p] = '0;
    end
    repeat (400) @(posedge env.sys.clk_i);
    setup_mem();
    foreach (lost[i]) begin
      env.sys.part_clk_en[lost[i].part] = 1'b1;
    end
  endtask

  task read_unverified(int unsigned p, output bit flag, output bit irq, output logic [31:0] all);
    logic [31:0] v;
    env.apb.rd(lhs_env::R_UNVERIFIED, all);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    flag = all[p];
    irq  = v[lhs_env::IRQ_UNVERIFIED_REPAIR];
  endtask

  task clear_unverified(int unsigned p);
    env.apb.wr(lhs_env::R_UNVERIFIED, 32'(1 << p));
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'(1 << lhs_env::IRQ_UNVERIFIED_REPAIR));
  endtask

  // Checks UNVERIFIED bit p and IRQ bit 9 against want, every other
  // partition's bit clear
  task expect_unverified(int unsigned p, bit want, string when);
    bit          flag;
    bit          irq;
    logic [31:0] all;
    read_unverified(p, flag, irq, all);
    tb_check(flag === want && irq === want && (all & ~(32'h1 << p)) == 32'h0,
             $sformatf("MB8: %s, UNVERIFIED %08h and IRQ_STATUS bit 9 %0b, expected bit %0d %0b", when, all, irq,
                       p, want));
    tb_check(env.ras.vif.irq === want,
             $sformatf("MB8: %s, irq_o %b with UNVERIFIED_REPAIR the only cause enabled, expected %0b", when,
                       env.ras.vif.irq, want));
  endtask

  // UNVERIFIED_REPAIR alone raises the interrupt
  task enable_unverified_irq();
    env.apb.wr(lhs_env::R_IRQ_ENABLE, 32'(1 << lhs_env::IRQ_UNVERIFIED_REPAIR));
  endtask

  // ===========================================================================
  // MB8: central reset at each phase of a repair
  // ===========================================================================

  // Memory 0 has a failing row that a spare row repairs, memory 1 is clean
  // and larger, so the session is still live after the verify pass
  function lhs_session unverified_session();
    lhs_mem_desc d = new();
    lhs_session  s;
    d.set_count(2);
    d.repair      = 1'b1;
    d.order       = 1'b0;
    d.backgrounds = 4'b0001;
    d.entry[0].set(6, 5, 16, 0, 2, 1, 2);
    d.entry[1].set(7, 7, 8, 0, 0, 0, 1);
    s = mem_session(UNV_PART, d, 4);
    build_memories(s);
    s.mmodels[0].add_fault(lhs_mem_fault::row_fault(9, 1'b1));
    return s;
  endfunction

  // Points 0 and 1 fall in the first pass and its analysis, 2 to 4 at and
  // just after the new word's write, 5 to 7 in the verify pass, 8 to 11 at
  // its end and 12 deep in the next memory
  task automatic unverified_point(lhs_session s, int unsigned point, int unsigned first_ops,
                                  int unsigned verify_ops);
    virtual lhs_tb_mem_if mv = env.parts[UNV_PART].mvif;
    case (point)
      0: wait_session_ops(s, first_ops / 2);
      1: begin
        wait_session_ops(s, first_ops);
        repeat (2) @(posedge mv.clk_i);
      end
      2, 3, 4: begin
        wait_new_write(mv, s.mdesc.entry[0].prior);
        repeat (point - 2) @(posedge mv.clk_i);
      end
      5:  wait_session_ops(s, first_ops + 5);
      6:  wait_session_ops(s, first_ops + verify_ops / 2);
      7:  wait_session_ops(s, first_ops + verify_ops - 2);
      12: wait_session_ops(s, first_ops + verify_ops + 600);
      default: begin
        int unsigned wait_cycles[4] = '{0, 3, 8, 30};
        wait_session_ops(s, first_ops + verify_ops);
        repeat (wait_cycles[point - 8]) @(posedge mv.clk_i);
      end
    endcase
  endtask

  task run_unverified();
    lhs_mem_collar collar = env.parts[UNV_PART].collar;
    int unsigned   set_cases = 0;
    int unsigned   clear_cases = 0;
    int unsigned   verify_set = 0;
    int unsigned   follow_ups = 0;
    logic [31:0]   v;
    setup_mem();
    env.sys.part_clk_en[UNV_PART] = 1'b1;
    env.apb.wr(lhs_env::R_IRQ_ENABLE, 32'hffff_ffff);
    env.apb.rd(lhs_env::R_IRQ_ENABLE, v);
    tb_check(v === 32'h0000_03ff, $sformatf("4.3.5: IRQ_ENABLE reads %08h after all ones were written, bits 9:0 expected",
                                            v));
    enable_unverified_irq();
    expect_unverified(UNV_PART, 1'b0, "after the power-on reset");

    for (int point = 0; point < int'(UNV_POINTS); point++) begin
      lhs_session      s = unverified_session();
      lhs_session      lost[$];
      lhs_repair_t     prior = s.mdesc.entry[0].prior;
      lhs_repair_t     loaded;
      int unsigned     first_ops;
      int unsigned     verify_ops;
      longint unsigned ops;
      int unsigned     rep_before;
      bit              next_loaded;
      bit              settled;
      lhs_mem_scope    scope;
      bit              want;
      bit              either;
      bit              flag;
      bit              irq;
      logic [31:0]     all;
      logic [31:0]     v;

      env.launch(s);
      expect_outcome(s, 0, MEM_REPAIRED, "MB8");
      expect_outcome(s, 1, MEM_PASS, "MB8");
      tb_check(s.mref.result[0].record.reruns == 0, "MB8: the repaired memory needs a rerun, test set-up");
      first_ops  = s.mref.result[0].first_pass_ops;
      verify_ops = s.mref.result[0].ops - first_ops;
      while (!s.started) begin
        @(posedge env.parts[UNV_PART].vif.clk_i);
      end
      rep_before = collar.rep_q.size();
      unverified_point(s, point, first_ops, verify_ops);
      tb_check(!s.ended && s.t_record == 0,
               $sformatf("MB8: the session ended before the central reset at point %0d, test set-up", point));

      lost.push_back(s);
      central_reset_restart(lost);
      enable_unverified_irq();
      tb_check(env.parts[UNV_PART].mvif.mem_en_o === 1'b0,
               "RST-2: mem_en_o still high after the central reset aborted the session");

      // Expected flag from the collar: a new word loaded whose verify pass
      // had not issued and compared all its reads. The pass has ended once
      // the next memory is loaded or its last read is compared.
      ops         = env.parts[UNV_PART].steps.ops - s.base_mem_ops;
      loaded      = collar.memory(6).repair;
      scope       = env.sb.scope_of(s);
      next_loaded = 1'b0;
      for (int k = rep_before; k < collar.rep_q.size(); k++) begin
        next_loaded |= collar.rep_q[k].id == 7;
      end
      settled = scope != null && scope.stopped && scope.stop_cycle > scope.last_op + VERIFY_SETTLE_CYCLES;
      either  = 1'b0;
      if (loaded == prior) begin
        want = 1'b0;
      end else if (ops < first_ops + verify_ops) begin
        want = 1'b1;
      end else if (next_loaded || settled) begin
        want = 1'b0;
      end else begin
        want   = 1'b1;
        either = 1'b1;
      end
      read_unverified(UNV_PART, flag, irq, all);
      tb_info($sformatf("MB8 central reset at point %0d: %0d operations (first pass %0d, verify %0d), collar word %012h, PRIOR %012h, flag %0b%s, UNVERIFIED %08h, IRQ bit 9 %0b",
                        point, ops, first_ops, verify_ops, loaded, prior, want, either ? " or 0" : "", all, irq));
      if (either) begin
        want = flag;
      end
      expect_unverified(UNV_PART, want, $sformatf("central reset at point %0d, ISO_STATUS after the link returned",
                                                  point));
      env.apb.rd(lhs_env::R_HELD, v);
      tb_check(v[UNV_PART] === 1'b1, $sformatf("RST-2: HELD %06h after a central reset in a live session", v));

      // W1C, then the ISO_STATUS that answers RELEASE sets it again
      clear_unverified(UNV_PART);
      expect_unverified(UNV_PART, 1'b0, $sformatf("W1C after the central reset at point %0d", point));
      env.sw_release(UNV_PART);
      repeat (600) @(posedge env.sys.clk_i);
      expect_unverified(UNV_PART, want, $sformatf("ISO_STATUS answering RELEASE after point %0d", point));
      env.apb.rd(lhs_env::R_HELD, v);
      tb_check(v[UNV_PART] === 1'b0, $sformatf("SES-17: HELD %06h after RELEASE", v));

      if (want && !either) begin
        set_cases++;
        verify_set += (ops > first_ops);
        unverified_clears(follow_ups++);
      end else if (!want) begin
        clear_cases++;
      end
      clear_unverified(UNV_PART);
      repeat (1000) @(posedge env.sys.clk_i);
    end

    tb_info($sformatf("MB8: %0d central resets left an unverified word (%0d in the verify pass), %0d left none",
                      set_cases, verify_set, clear_cases));
    tb_check(set_cases >= 2 && verify_set != 0 && clear_cases >= 2,
             "MB8: the central resets did not reach both a loaded unverified word and none, test set-up");
  endtask

  // The flag leaves the engine only at a power-on reset of the partition or
  // the next memory START. An engine reset alone keeps it, so its held
  // report carries it again.
  task unverified_clears(int unsigned which);
    clear_unverified(UNV_PART);
    env.engine_reset(UNV_PART, 20);
    repeat (600) @(posedge env.sys.clk_i);
    expect_unverified(UNV_PART, 1'b1, "ISO_STATUS after an engine reset of the idle engine");
    clear_unverified(UNV_PART);

    if (which % 2 == 0) begin
      lhs_session s = mem_session(UNV_PART, small_desc(2, 4), 4);
      env.launch(s);
      env.wait_records(1000000);
      expect_unverified(UNV_PART, 1'b0, "the next memory session ran from START");
      env.engine_reset(UNV_PART, 20);
      repeat (600) @(posedge env.sys.clk_i);
      expect_unverified(UNV_PART, 1'b0, "ISO_STATUS after an engine reset that follows the next memory session");
    end else begin
      env.por_reset(UNV_PART, 20);
      repeat (600) @(posedge env.sys.clk_i);
      tb_check(env.parts[UNV_PART].collar.memory(6) == null || env.parts[UNV_PART].collar.memory(6).repair == '0,
               "MBS-3: the collar kept a repair word through the power-on reset");
      expect_unverified(UNV_PART, 1'b0, "ISO_STATUS after a power-on reset of the partition");
      env.engine_reset(UNV_PART, 20);
      repeat (600) @(posedge env.sys.clk_i);
      expect_unverified(UNV_PART, 1'b0, "ISO_STATUS after an engine reset that follows the power-on reset");
    end
  endtask

  // ===========================================================================
  // MBS-21: link fall while the last records wait behind a full ring
  // ===========================================================================

  // The ring holds two records. Case 0: three memories, DONE and every
  // result arrived, the last record held in the row. Case 1: eight memories,
  // DONE with results still queued in the engine. Case 2: six memories,
  // ABORT in the fourth, every counted result arrived.
  localparam int unsigned FALL_CASES = 3;

  function lhs_session fall_session(int unsigned kind);
    int unsigned counts[FALL_CASES] = '{3, 8, 6};
    lhs_session  s = mem_session(FALL_PART, small_desc(counts[kind], 5, 4), 4);
    build_memories(s);
    foreach (s.mmodels[i]) begin
      if (i % 2 == 1) begin
        s.mmodels[i].add_fault(lhs_mem_fault::stuck_at(tb_range(0, s.mmodels[i].words - 1), 0, tb_chance(50)));
      end
    end
    return s;
  endfunction

  task automatic ring_fill(output int unsigned records);
    logic [31:0] head;
    env.read_ring_head(head);
    records = (int'(head) + env.ring_size - env.ring_tail) % env.ring_size;
  endtask

  task run_fall(bit central);
    string what = central ? "central reset" : "engine reset";
    env.ring_size = 3;
    env.sw_hold   = 1'b1;
    setup_mem();
    env.sys.part_clk_en[FALL_PART] = 1'b1;

    for (int kind = 0; kind < int'(FALL_CASES); kind++) begin
      lhs_session  s = fall_session(kind);
      int unsigned n = s.mdesc.count;
      int unsigned in_ring;
      int unsigned counted;
      logic [31:0] v;
      env.launch(s);
      counted = n;
      if (kind == 2) begin
        int unsigned ops = 0;
        for (int i = 0; i < 3; i++) begin
          ops += s.mref.result[i].ops;
        end
        while (!s.started) begin
          @(posedge env.parts[FALL_PART].vif.clk_i);
        end
        wait_session_ops(s, ops + s.mref.result[3].ops / 2);
        s.exp_status = STATUS_SOFTWARE_ABORT;
        env.sw_abort(FALL_PART);
        counted = 3;
        while (env.parts[FALL_PART].mvif.mem_en_o === 1'b1) begin
          @(posedge env.parts[FALL_PART].vif.clk_i);
        end
      end else begin
        while (!s.ended) begin
          repeat (100) @(posedge env.sys.clk_i);
        end
      end
      repeat (3000) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(FALL_PART * 4), v);
      tb_check(v[2:0] == ROW_RECORD, $sformatf("MBS-21: PART_STATUS %08h with the ring full, case %0d", v, kind));
      ring_fill(in_ring);
      tb_check(in_ring == 2, $sformatf("MBS-21: %0d records in a ring of two before the %s, test set-up", in_ring,
                                       what));

      if (central) begin
        lhs_session lost[$];
        logic [31:0] head;
        lost.push_back(s);
        central_reset_restart(lost);
        env.sw_hold = 1'b1;
        repeat (4000) @(posedge env.sys.clk_i);
        env.read_ring_head(head);
        tb_check(head == 0, $sformatf("SES-21: RING_HEAD %0d after a central reset dropped the row, case %0d", head,
                                      kind));
        env.apb.rd(lhs_env::R_HELD, v);
        tb_check(v[FALL_PART] === (kind == 2),
                 $sformatf("RST-2: HELD %06h after a central reset of a %s session", v,
                           (kind == 2) ? "held" : "finished"));
        tb_check(env.parts[FALL_PART].vif.clamp === (kind == 2) && env.parts[FALL_PART].mvif.mem_en_o === 1'b0,
                 $sformatf("RST-2: the central reset moved the partition, case %0d", kind));
      end else begin
        if (kind == 1) begin
          s.exp_status = STATUS_ENGINE_RESET;
        end
        env.engine_reset(FALL_PART, 30);
        repeat (1000) @(posedge env.sys.clk_i);
        env.sw_hold = 1'b0;
        env.wait_records(1000000);
        env.sw_hold = 1'b1;
        tb_check(s.seen_status == s.exp_status,
                 $sformatf("MBS-21: status %0d after an engine reset behind a full ring, expected %0d, case %0d",
                           s.seen_status, s.exp_status, kind));
        if (kind == 1) begin
          tb_check(s.mem_seen >= in_ring && s.mem_seen < n,
                   $sformatf("MBS-21: %0d memory records written, at least the %0d in the ring and fewer than %0d",
                             s.mem_seen, in_ring, n));
        end else begin
          tb_check(s.mem_seen == counted,
                   $sformatf("MBS-21: %0d memory records written, every one of the %0d counted expected, case %0d",
                             s.mem_seen, counted, kind));
        end
      end
      tb_info($sformatf("MBS-21 %s in case %0d with %0d records in the ring: %s", what, kind, in_ring,
                        central ? "row dropped" : $sformatf("status %0d, %0d of %0d memory records", s.seen_status,
                                                             s.mem_seen, n)));
      if (kind == 2) begin
        env.sw_release(FALL_PART);
      end
      repeat (2000) @(posedge env.sys.clk_i);
    end

    // The partition serves a whole session afterwards
    begin
      lhs_session s = fall_session(0);
      env.sw_hold = 1'b0;
      env.launch(s);
      env.wait_records(1000000);
      tb_check(s.mem_seen == s.mdesc.count,
               $sformatf("MBS-21: %0d memory records of the session after the %s", s.mem_seen, what));
    end
  endtask

  // ===========================================================================
  // PRIOR with two entries on one row or one bit
  // ===========================================================================

  // Every partition output that a session moves, against its reset value,
  // from the push until the record
  bit          still_stop;
  int unsigned still_moves;

  task automatic watch_still(int unsigned p);
    virtual lhs_part_if   pv = env.parts[p].vif;
    virtual lhs_tb_mem_if mv = env.parts[p].mvif;
    while (!still_stop) begin
      @(pv.quiesce_req or pv.clamp or pv.part_reset or pv.scan_en or pv.shift_en or pv.capture_full
        or pv.capture_half or mv.mem_en_o or mv.mem_id_o or mv.mem_addr_o or mv.mem_we_o or mv.mem_re_o
        or mv.mem_wdata_o or mv.rep_we_o or mv.rep_id_o or mv.rep_data_o);
      if (still_stop) begin
        break;
      end
      if (pv.quiesce_req !== 1'b0 || pv.clamp !== 1'b0 || pv.part_reset !== 1'b0 || pv.scan_en !== 1'b0
          || pv.shift_en !== '0 || pv.capture_full !== 1'b0 || pv.capture_half !== 1'b0 || mv.mem_en_o !== 1'b0
          || mv.mem_id_o !== '0 || mv.mem_addr_o !== '0 || mv.mem_we_o !== 1'b0 || mv.mem_re_o !== 1'b0
          || mv.mem_wdata_o !== '0 || mv.rep_we_o !== 1'b0 || mv.rep_id_o !== '0 || mv.rep_data_o !== '0) begin
        still_moves++;
        tb_error($sformatf("MBS-7: partition %0d output moved during a session with a bad descriptor: quiesce %b clamp %b reset %b scan %b mem_en %b we %b re %b rep_we %b rep_data %012h",
                           p, pv.quiesce_req, pv.clamp, pv.part_reset, pv.scan_en, mv.mem_en_o, mv.mem_we_o,
                           mv.mem_re_o, mv.rep_we_o, mv.rep_data_o));
      end
    end
  endtask

  task run_prior_pairs();
    lhs_session  bad[$];
    logic [31:0] v;
    still_stop  = 1'b0;
    still_moves = 0;
    setup_mem();
    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'(1 << lhs_env::IRQ_BAD_DESCRIPTOR));

    // Each rule on the first, a middle and the last entry, one partition each
    for (int k = 0; k < 6; k++) begin
      lhs_mem_desc d = small_desc(3, 5, 3);
      lhs_session  s;
      int unsigned p = PAIR_PART + k;
      d.make_violation(lhs_mdesc_violation_e'(MDV_PAIR_FIRST + k % 2), k / 2);
      s = mem_session(p, d, 8);
      env.sys.part_clk_en[p] = 1'b1;
      fork
        automatic int unsigned watched = p;
        watch_still(watched);
      join_none
      env.launch(s);
      bad.push_back(s);
    end
    env.wait_records(1000000);
    still_stop = 1'b1;
    #1;

    foreach (bad[i]) begin
      int unsigned p = bad[i].part;
      tb_check(bad[i].seen_status == STATUS_BAD_DESCRIPTOR,
               $sformatf("MBS-6: PRIOR %s at entry %0d ended with status %0d", bad[i].mdesc.violation.name(),
                         bad[i].mdesc.violation_at, bad[i].seen_status));
      tb_check(env.parts[p].sessions_seen == 0,
               $sformatf("MBS-7: partition %0d was quiesced for a session with a bad descriptor", p));
      tb_check(env.parts[p].collar.ops == 0 && env.parts[p].collar.rep_writes == 0,
               $sformatf("MBS-7: partition %0d saw memory or repair writes without a session", p));
      env.sb.check_mem_reads(bad[i], $sformatf("bad descriptor session %0d", bad[i].id), 1'b0);
    end
    tb_check(still_moves == 0,
             $sformatf("MBS-7: %0d output changes on partitions with a bad descriptor", still_moves));
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_BAD_DESCRIPTOR] === 1'b1, "MBS-6: BAD_DESCRIPTOR not set");

    // The dropped configuration never runs, and the next one does
    begin
      lhs_session s = mem_session(PAIR_PART, small_desc(2, 4), 4);
      env.launch(s);
      env.wait_records(1000000);
      tb_check(s.seen_status inside {STATUS_PASS, STATUS_FAIL} && s.mem_seen == 2,
               $sformatf("MBS-7: session after a bad descriptor ended with status %0d and %0d memory records",
                         s.seen_status, s.mem_seen));
    end
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_mem_closure_test(string name, lhs_env env);
  lhs_test_mem_closure t;
  if (!(name inside {"mem_unverified", "mem_fall_central", "mem_fall_engine", "mem_prior_pairs"})) begin
    return null;
  end
  t = new(env, name);
  return t;
endfunction

// =============================================================================
// lhs_tb_tests_reset_budget.svh
// Power-on reset in sequencing and budget level tests
// =============================================================================

typedef enum int {
  POR_IN_QUIESCE  = 0,
  POR_IN_CLAMP    = 1,
  POR_IN_READY    = 2,
  POR_IN_SHIFT    = 3
} lhs_por_point_e;

class lhs_test_reset_budget extends lhs_test_base;

  localparam int unsigned CLK_PERIOD_PS = 3334;
  localparam int unsigned VICTIM        = 5;
  localparam int unsigned BYSTANDER     = 9;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    case (name)
      "por_quiesce": begin
        setup();
        run_por_quiesce();
      end
      "budget_level": begin
        env.level_budget[0]  = 10;
        env.level_budget[1]  = 60;
        env.ack_timing_check = 1'b1;
        setup();
        run_budget_level();
      end
      default: tb_error($sformatf("no test %s in this file", name));
    endcase
  endtask

  // ===========================================================================
  // Power-on reset before shifting
  // ===========================================================================

  // Each point of the victim's sequence is hit with the bystander's session
  // shifting, then the victim is released and tested again
  task run_por_quiesce();
    lhs_por_point_e points[4] = '{POR_IN_QUIESCE, POR_IN_CLAMP, POR_IN_READY, POR_IN_SHIFT};
    env.sb.check_loads = 1'b0;
    foreach (points[i]) begin
      por_phase(points[i]);
    end
    env.sb.check_loads = 1'b1;
    env.launch(plain_session(VICTIM, 9, 3, 5, CAPTURE_HALF_FULL));
    env.wait_records(1000000);
  endtask

  function string point_name(lhs_por_point_e point);
    case (point)
      POR_IN_QUIESCE: return "QUIESCE";
      POR_IN_CLAMP:   return "CLAMP";
      POR_IN_READY:   return "READY";
      default:        return "shifting";
    endcase
  endfunction

  task por_phase(lhs_por_point_e point);
    lhs_session    victim;
    lhs_session    bystander;
    lhs_part_model pm = env.parts[VICTIM];
    string         where = point_name(point);
    int unsigned   bystander_shifts;
    bit            reached;

    // Bystander first, shifting before the victim is pushed
    bystander = plain_session(BYSTANDER, 40, 30, 8, CAPTURE_HALF);
    env.launch(bystander);
    wait_shifts_of(BYSTANDER, 10, reached);

    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'hff);
    env.apb.wr(lhs_env::R_FAULT_STATUS, 32'hf);

    victim = plain_session(VICTIM, 40, 40, 8, CAPTURE_FULL);
    victim.want_status = STATUS_INVALID_STATE;
    if (point == POR_IN_QUIESCE) begin
      pm.qack_mode = QACK_NEVER;
    end
    env.launch(victim);

    // Reach the point
    reached = 1'b0;
    case (point)
      POR_IN_QUIESCE: begin
        wait_port(VICTIM, "quiesce_req", 200000, reached);
        repeat (tb_range(3, 60)) @(posedge pm.vif.clk_i);
        tb_check(pm.vif.quiesce_ack === 1'b0 && pm.vif.clamp === 1'b0,
                 "PAR-9: the victim left QUIESCE before its power-on reset, test set-up");
      end
      POR_IN_CLAMP: begin
        // Clamp first sampled high one cycle into CLAMP, which lasts 4
        wait_port(VICTIM, "clamp", 200000, reached);
        repeat (tb_range(0, 2)) @(posedge pm.vif.clk_i);
      end
      POR_IN_READY: begin
        wait_port(VICTIM, "clamp", 200000, reached);
        repeat (6) @(posedge pm.vif.clk_i);
      end
      default: begin
        wait_shifts_of(VICTIM, 20, reached);
      end
    endcase
    if (point != POR_IN_SHIFT) begin
      tb_check(pm.vif.scan_en === 1'b0 && pm.shifts[0] == victim.base_shifts,
               $sformatf("PAR-9: the victim shifted before its power-on reset in %s, test set-up", where));
    end
    tb_check(bystander.t_record == 0 && env.parts[BYSTANDER].running,
             $sformatf("the bystander's session ended before the power-on reset in %s, test set-up", where));
    tb_info($sformatf("por_quiesce: power-on reset of partition %0d in %s", VICTIM, where));

    // Pulse, with the bystander still shifting
    bystander_shifts = env.parts[BYSTANDER].shifts[0];
    pulse_por(VICTIM, tb_range(3, 30), where);
    pm.qack_mode = QACK_NORMAL;

    // HELD once the reset has ended. The bystander must have shifted since
    // the pulse began, over more cycles than a capture window takes.
    wait_held_outputs(VICTIM, 16, where);
    tb_check(env.parts[BYSTANDER].shifts[0] > bystander_shifts,
             $sformatf("PAR-9: partition %0d stopped shifting after the power-on reset of partition %0d (%s)",
                       BYSTANDER, VICTIM, where));
    wait_record(victim, where);
    check_aborted(victim, where);
    check_release(VICTIM, where);
    env.wait_records(1000000);
    tb_check(bystander.seen_status == STATUS_PASS,
             $sformatf("the bystander's session ended with status %0d beside the power-on reset in %s",
                       bystander.seen_status, where));
  endtask

  task wait_shifts_of(int unsigned p, int unsigned shifts, output bit reached);
    int unsigned start = env.parts[p].shifts[0];
    int unsigned n     = 0;
    while (env.parts[p].shifts[0] < start + shifts && n < 500000) begin
      @(posedge env.sys.clk_i);
      n++;
    end
    reached = env.parts[p].shifts[0] >= start + shifts;
    tb_check(reached, $sformatf("partition %0d never shifted %0d times", p, shifts));
  endtask

  // Waits for a sequencing output sampled high at a partition edge
  task wait_port(int unsigned p, string which, int unsigned max_cycles, output bit reached);
    virtual lhs_part_if vif = env.parts[p].vif;
    int unsigned n = 0;
    reached = 1'b0;
    while (!reached && n < max_cycles) begin
      @(posedge vif.clk_i);
      n++;
      reached = (which == "clamp") ? (vif.clamp === 1'b1) : (vif.quiesce_req === 1'b1);
    end
    tb_check(reached, $sformatf("partition %0d: %s never rose", p, which));
  endtask

  // RST-4, PAR-9: every sequencing output and every enable low in every
  // cycle of the pulse. The engine reset stays high throughout.
  task pulse_por(int unsigned p, int unsigned cycles, string where);
    virtual lhs_part_if vif = env.parts[p].vif;
    int unsigned bad = 0;
    @(posedge vif.clk_i);
    #(50);
    env.sys.part_por_n[p] = 1'b0;
    #(1);
    tb_check(vif.quiesce_req === 1'b0 && vif.clamp === 1'b0 && vif.part_reset === 1'b0,
             $sformatf("RST-4: partition %0d sequencing outputs req %b clamp %b reset %b at the power-on reset (%s)",
                       p, vif.quiesce_req, vif.clamp, vif.part_reset, where));
    repeat (cycles) begin
      @(posedge vif.clk_i);
      if (vif.quiesce_req !== 1'b0 || vif.clamp !== 1'b0 || vif.part_reset !== 1'b0
          || vif.scan_en !== 1'b0 || vif.shift_en !== '0 || vif.capture_full !== 1'b0
          || vif.capture_half !== 1'b0) begin
        bad++;
      end
    end
    tb_check(bad == 0, $sformatf("PAR-9: partition %0d outputs high in %0d of %0d cycles of the power-on reset (%s)",
                                 p, bad, cycles, where));
    env.sys.part_por_n[p] <= 1'b1;
  endtask

  // PAR-9, PAR-6: HELD is entered once the reset has ended, and stays with
  // every enable low
  task wait_held_outputs(int unsigned p, int unsigned max_cycles, string where);
    virtual lhs_part_if vif = env.parts[p].vif;
    int unsigned n = 0;
    int unsigned bad = 0;
    while (!(vif.quiesce_req === 1'b1 && vif.clamp === 1'b1 && vif.part_reset === 1'b1) && n < max_cycles) begin
      @(posedge vif.clk_i);
      n++;
    end
    if (vif.quiesce_req === 1'b1 && vif.clamp === 1'b1 && vif.part_reset === 1'b1) begin
      tb_info($sformatf("por_quiesce: HELD %0d cycles after the power-on reset in %s ended", n, where));
    end
    tb_check(vif.quiesce_req === 1'b1 && vif.clamp === 1'b1 && vif.part_reset === 1'b1,
             $sformatf("PAR-9: partition %0d not HELD %0d cycles after its power-on reset in %s (req %b clamp %b reset %b)",
                       p, max_cycles, where, vif.quiesce_req, vif.clamp, vif.part_reset));
    repeat (200) begin
      @(posedge vif.clk_i);
      if (vif.quiesce_req !== 1'b1 || vif.clamp !== 1'b1 || vif.part_reset !== 1'b1 || vif.scan_en !== 1'b0
          || vif.capture_full !== 1'b0 || vif.capture_half !== 1'b0) begin
        bad++;
      end
    end
    tb_check(bad == 0, $sformatf("PAR-6: partition %0d left HELD or enabled scan in %0d of 200 cycles (%s)",
                                 p, bad, where));
  endtask

  // Record of the aborted session. A record that never comes is an error,
  // and the session is then aborted by software so the next phase can run.
  task wait_record(lhs_session s, string where);
    longint unsigned start = env.cycle;
    while (s.t_record == 0 && env.cycle - start < 200000) begin
      repeat (env.sw_poll_gap) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
    if (s.t_record != 0) begin
      return;
    end
    tb_error($sformatf("PAR-9: no record for the session of partition %0d after its power-on reset in %s",
                       s.part, where));
    s.abort_ok = 1'b1;
    env.sw_abort(s.part);
    while (s.t_record == 0 && env.cycle - start < 400000) begin
      repeat (env.sw_poll_gap) @(posedge env.sys.clk_i);
      env.drain_ring();
    end
  endtask

  // Status, zero engine fields, events, RAS and the session-table row
  task check_aborted(lhs_session s, string where);
    logic [31:0] v;
    bit          found = 1'b0;
    foreach (env.sb.failed[i]) begin
      lhs_record_t r = env.sb.failed[i];
      if (r.part == s.part && r.status == STATUS_INVALID_STATE && i == env.sb.failed.size() - 1) begin
        lhs_record_t z = r;
        found    = 1'b1;
        z.part   = '0;
        z.status = STATUS_PASS;
        z.tag    = '0;
        tb_check(z == '0, $sformatf("section 7.6: record after the power-on reset in %s has engine fields %h",
                                    where, r));
      end
    end
    tb_check(found, $sformatf("PAR-9: last failed record is not INVALID_STATE for partition %0d (%s)",
                              s.part, where));

    // Events of section 6.6 and the fault of an engine's invalid state
    repeat (4) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_SESSION_DONE] === 1'b1 && v[lhs_env::IRQ_SESSION_FAIL] === 1'b1,
             $sformatf("section 6.6: IRQ_STATUS %02h after the power-on reset in %s, SESSION_DONE and SESSION_FAIL expected",
                       v[7:0], where));
    tb_check(env.ras.vif.irq === 1'b1, $sformatf("REG-8: irq_o low after the power-on reset in %s", where));
    env.apb.rd(lhs_env::R_FAULT_STATUS, v);
    tb_check(v[3:0] === 4'b1000,
             $sformatf("PAR-9, SES-23: FAULT_STATUS %01h after the power-on reset in %s, INVALID_STATE alone expected",
                       v[3:0], where));
    tb_check(env.ras.vif.fault === 1'b1, $sformatf("REG-8: fault_o low after the power-on reset in %s", where));

    // Row idle, partition held, link up, tokens returned
    env.apb.rd(lhs_env::R_PART_STATUS + 12'(s.part * 4), v);
    tb_check(v[2:0] == ROW_IDLE && v[3] === 1'b1 && v[7:4] == ISO_HELD && v[12] === 1'b1,
             $sformatf("SES-11: PART_STATUS %08h after the power-on reset in %s, row IDLE, HELD, ISO 7 and link up expected",
                       v, where));
    env.apb.rd(lhs_env::R_PART_TOKENS + 12'(s.part * 4), v);
    tb_check(v[12:0] == '0, $sformatf("PART_TOKENS %0d after the session ended (%s)", v[12:0], where));
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[s.part] === 1'b1, $sformatf("SES-11: HELD %06h after the power-on reset in %s", v[23:0], where));
  endtask

  // PAR-6: RELEASE removes the reset, then the clamp 4 cycles later, then
  // the request 4 cycles after that
  task check_release(int unsigned p, string where);
    virtual lhs_part_if vif = env.parts[p].vif;
    longint unsigned t_reset;
    longint unsigned t_clamp;
    longint unsigned t_req;
    longint unsigned n = 0;
    logic [31:0]     v;
    env.sw_release(p);
    while (vif.part_reset !== 1'b0 && n < 20000) begin
      @(posedge vif.clk_i);
      n++;
    end
    t_reset = n;
    while (vif.clamp !== 1'b0 && n < 20000) begin
      @(posedge vif.clk_i);
      n++;
    end
    t_clamp = n;
    while (vif.quiesce_req !== 1'b0 && n < 20000) begin
      @(posedge vif.clk_i);
      n++;
    end
    t_req = n;
    tb_check(n < 20000 && t_clamp - t_reset == 4 && t_req - t_clamp == 4,
             $sformatf("PAR-6: release after the power-on reset in %s, clamp %0d and request %0d cycles apart",
                       where, t_clamp - t_reset, t_req - t_clamp));
    n = 0;
    do begin
      repeat (100) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(p * 4), v);
      n++;
    end while ((v[3] !== 1'b0 || v[7:4] != ISO_IDLE) && n < 100);
    tb_check(v[3] === 1'b0 && v[7:4] == ISO_IDLE,
             $sformatf("SES-17: PART_STATUS %08h after RELEASE (%s), not held and ISO 0 expected", v, where));
  endtask

  // ===========================================================================
  // Budget level
  // ===========================================================================

  // Three sessions whose divider-16 prices sum to more than level 1's 60
  // tokens. Cuts are read while pending, and the next request follows each
  // acknowledge as soon as the handshake allows.
  task run_budget_level();
    logic [31:0] v;
    int unsigned parts[3] = '{5, 9, 13};

    env.sb.strict_timing = 1'b0;
    env.reg_poll_enable  = 1'b0;
    env.apb.rd(lhs_env::R_BUDGET, v);
    tb_check(v[30:28] == 3'(NUM_LEVELS - 1),
             $sformatf("BUDGET.LEVEL %0d after the first request, expected %0d", v[30:28], NUM_LEVELS - 1));

    foreach (parts[i]) begin
      env.launch(plain_session(parts[i], 64, 60, 4, capture_order_e'(tb_range(0, 3))));
    end
    wait_running(parts);

    level_on_wires(3'd1);
    request_and_read(3'd1);
    request_and_read(3'd0);
    request_and_read(3'd3);
    repeat (tb_range(500, 2000)) @(posedge env.sys.clk_i);
    request_and_read(3'd1);
    request_and_read(3'(NUM_LEVELS - 1));

    env.reg_poll_enable = 1'b1;
    env.wait_records(3000000);
  endtask

  task wait_running(int unsigned parts[3]);
    int unsigned n = 0;
    bit          all;
    do begin
      repeat (100) @(posedge env.sys.clk_i);
      all = 1'b1;
      foreach (parts[i]) begin
        all &= env.parts[parts[i]].shifts[0] > 8;
      end
      n++;
    end while (!all && n < 2000);
    tb_check(all, "the three sessions never all shifted, test set-up");
  endtask

  // A level on pwr_level_i without a request is not requested
  task level_on_wires(logic [LEVEL_W-1:0] level);
    logic [31:0] v;
    @(negedge env.sys.clk_i);
    env.pwr.vif.level <= level;
    repeat (20) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_BUDGET, v);
    tb_check(v[30:28] == env.pwr.level_req,
             $sformatf("BUDGET.LEVEL %0d with level %0d on pwr_level_i and no request, expected %0d",
                       v[30:28], level, env.pwr.level_req));
  endtask

  // One request through the power controller model, with BUDGET and STATUS
  // read back to back from before its edge 3 until after its acknowledge.
  // A read executed at edge E returns the state left by edge E - 1 (REG-1),
  // so with edges counted as in TOK-6 LEVEL is new from E = 4, and ACKED is
  // new from the first edge that samples the acknowledge high.
  task request_and_read(logic [LEVEL_W-1:0] level);
    logic [LEVEL_W-1:0] old_level  = env.pwr.level_req;
    int unsigned        old_budget = env.budget_of(env.pwr.level_acked);
    int unsigned        new_budget = env.budget_of(level);
    bit                 is_cut     = new_budget < old_budget;
    int unsigned        held;
    time                t_edge0;
    time                t_ack;
    bit                 reads_done;
    int unsigned        reads;
    int unsigned        pending_reads;
    int unsigned        early_reads;
    string              edges;

    if (is_cut) begin
      env.read_held_total(held);
      tb_check(held > new_budget,
               $sformatf("held total %0d fits level %0d's budget %0d before the cut, test set-up", held, level,
                         new_budget));
    end

    fork
      env.pwr.request(level);

      // Edge 0 and the first edge that samples the acknowledge high
      begin
        t_edge0 = 0;
        t_ack   = 0;
        while (!reads_done) begin
          @(posedge env.sys.clk_i);
          if (t_edge0 == 0 && env.pwr.vif.req === 1'b1) begin
            t_edge0 = $time;
          end
          if (t_edge0 != 0 && t_ack == 0 && env.pwr.vif.ack === 1'b1) begin
            t_ack = $time;
          end
        end
      end

      begin
        int unsigned after = 0;
        wait (env.pwr.in_request);

        // Random alignment, so that the seeds place reads on both sides of
        // edge 4
        repeat (tb_range(0, 2)) @(posedge env.sys.clk_i);
        while (after < 3) begin
          logic [31:0] v;
          bit          status_read;
          time         t_exec;
          int          e;
          bit          acked_new;
          status_read = (reads % 3) == 2;
          env.apb.rd(status_read ? lhs_env::R_STATUS : lhs_env::R_BUDGET, v);
          t_exec    = $time - CLK_PERIOD_PS;
          e         = int'((t_exec - t_edge0 + CLK_PERIOD_PS / 2) / CLK_PERIOD_PS);
          acked_new = t_ack != 0 && t_ack <= t_exec;
          reads++;
          if (!env.pwr.in_request) begin
            after++;
          end
          if (status_read) begin
            if (is_cut && e >= 4 && !acked_new) begin
              tb_check(v[1] === 1'b1,
                       $sformatf("TOK-7: CUT_ACTIVE 0 at edge %0d of the cut to level %0d", e, level));
            end else if (e <= 3 || !is_cut) begin
              tb_check(v[1] === 1'b0,
                       $sformatf("TOK-7: CUT_ACTIVE 1 at edge %0d of the %s to level %0d", e,
                                 is_cut ? "cut" : "rise", level));
            end
            continue;
          end
          edges = $sformatf("%s %0d", edges, e);
          if (e <= 3) begin
            early_reads++;
          end
          if (is_cut && e >= 4 && !acked_new) begin
            pending_reads++;
          end
          tb_check(v[30:28] == ((e >= 4) ? level : old_level),
                   $sformatf("BUDGET.LEVEL %0d at edge %0d of the %s from level %0d to %0d (acknowledge %s), expected %0d",
                             v[30:28], e, is_cut ? "cut" : "rise", old_level, level,
                             acked_new ? "seen" : "not seen", (e >= 4) ? level : old_level));
          tb_check(v[25:16] == 10'(acked_new ? new_budget : old_budget),
                   $sformatf("TOK-5: BUDGET.ACKED %0d at edge %0d of the request for level %0d (acknowledge %s), expected %0d",
                             v[25:16], e, level, acked_new ? "seen" : "not seen",
                             acked_new ? new_budget : old_budget));
          tb_check(v[9:0] == 10'((e >= 4 || acked_new) ? new_budget : old_budget),
                   $sformatf("TOK-5: BUDGET.IN_FORCE %0d at edge %0d of the %s to level %0d, expected %0d",
                             v[9:0], e, is_cut ? "cut" : "rise", level,
                             (e >= 4 || acked_new) ? new_budget : old_budget));
        end
        reads_done = 1'b1;
      end
    join

    tb_info($sformatf("budget_level: %s from level %0d to %0d, acknowledge first sampled high at edge %0d, %0d reads, %0d before edge 4, %0d while pending, BUDGET at edges%s",
                      is_cut ? "cut" : "rise", old_level, level,
                      int'((t_ack - t_edge0) / CLK_PERIOD_PS), reads, early_reads, pending_reads, edges));
    if (is_cut) begin
      tb_check(pending_reads > 0,
               $sformatf("no BUDGET read landed while the cut to level %0d was pending, test set-up", level));
    end
  endtask

endclass

// Tests of this file by name, then those of the coverage file, or null
function automatic lhs_test_base lhs_more_test(string name, lhs_env env);
  lhs_test_reset_budget t;
  if (!(name inside {"por_quiesce", "budget_level"})) begin
    return lhs_cover_test(name, env);
  end
  t = new(env, name);
  return t;
endfunction

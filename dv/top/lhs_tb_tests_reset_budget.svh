// =============================================================================
// lhs_tb_tests_reset_budget.svh
// Power-on reset, seed credit and budget level tests
// =============================================================================

typedef enum int {
  POR_IN_QUIESCE      = 0,
  POR_IN_CLAMP        = 1,
  POR_IN_READY        = 2,
  POR_IN_SHIFT        = 3,
  POR_IN_RESET        = 4,
  POR_IN_UNCLAMP      = 5,
  POR_IN_UNQUIESCE    = 6,
  POR_IN_ACK_WAIT_END = 7,
  POR_IN_ACK_WAIT     = 8
} lhs_por_point_e;

class lhs_test_reset_budget extends lhs_test_base;

  localparam int unsigned CLK_PERIOD_PS   = 3334;
  localparam int unsigned VICTIM          = 5;
  localparam int unsigned BYSTANDER       = 9;
  localparam int unsigned ACK_HOLD_CYCLES = 20000;
  localparam int unsigned CREDIT_PART     = 7;
  localparam int unsigned CREDIT_PATTERNS = 520;

  // Cycles of CLAMP, UNCLAMP and UNQUIESCE, and of RESET, in lhs_iso. The
  // pulse lands one edge after the drawn wait, so the draw stops one edge
  // short of the last cycle of the state.
  localparam int unsigned STATE_EDGES     = 4;
  localparam int unsigned RESET_EDGES     = 16;
  localparam int unsigned SETTLE_PS       = 50;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    case (name)
      "por_quiesce": begin
        setup();
        run_por_quiesce();
      end
      "por_release": begin
        setup();
        run_por_release();
      end
      "por_ack_wait": begin
        setup();
        run_por_ack_wait();
      end
      "seed_credit": begin
        setup();
        run_seed_credit();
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
      POR_IN_QUIESCE:      return "QUIESCE";
      POR_IN_CLAMP:        return "CLAMP";
      POR_IN_READY:        return "READY";
      POR_IN_RESET:        return "RESET of the release sequence";
      POR_IN_UNCLAMP:      return "UNCLAMP of the release sequence";
      POR_IN_UNQUIESCE:    return "UNQUIESCE of the release sequence";
      POR_IN_ACK_WAIT_END: return "ACK_WAIT at the end of the session";
      POR_IN_ACK_WAIT:     return "ACK_WAIT at the start of the session";
      default:             return "shifting";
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
        wait_entry(VICTIM, POR_IN_CLAMP, 200000, reached);
        repeat (tb_range(0, STATE_EDGES - 2)) @(posedge pm.vif.clk_i);
      end
      POR_IN_READY: begin
        wait_entry(VICTIM, POR_IN_CLAMP, 200000, reached);
        repeat (STATE_EDGES + 2) @(posedge pm.vif.clk_i);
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
    pulse_por(VICTIM, tb_range(3, 30), point);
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

  // ===========================================================================
  // Power-on reset in the release sequence and in ACK_WAIT
  // ===========================================================================

  task run_por_release();
    lhs_por_point_e points[4] = '{POR_IN_RESET, POR_IN_UNCLAMP, POR_IN_UNQUIESCE, POR_IN_ACK_WAIT_END};
    // Room for every point to report when the first ones fail
    lhs_tb_log_pkg::tb_max_errors = 60;
    env.sb.check_loads = 1'b0;
    foreach (points[i]) begin
      por_release_phase(points[i]);
    end
    env.sb.check_loads = 1'b1;
    env.launch(plain_session(VICTIM, 9, 3, 5, CAPTURE_HALF_FULL));
    env.wait_records(1000000);
  endtask

  // The session starts while the sequencer still waits for the acknowledge
  // of the request that a RELEASE dropped
  task run_por_ack_wait();
    env.sb.check_loads = 1'b0;
    hold_partition(VICTIM);
    por_release_phase(POR_IN_ACK_WAIT);
    env.sb.check_loads = 1'b1;
    env.launch(plain_session(VICTIM, 9, 3, 5, CAPTURE_HALF_FULL));
    env.wait_records(1000000);
  endtask

  // Software abort in READY, which leaves the partition held (SES-13)
  task hold_partition(int unsigned p);
    lhs_session  s = plain_session(p, 10, 4, 4, CAPTURE_FULL);
    logic [31:0] v;
    bit          reached;
    s.want_status = STATUS_SOFTWARE_ABORT;
    env.launch(s);
    wait_port(p, "clamp", 200000, reached);
    env.sw_abort(p);
    env.wait_records(1000000);
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[p] === 1'b1, $sformatf("partition %0d not held after a software abort in READY, test set-up", p));
  endtask

  task por_release_phase(lhs_por_point_e point);
    lhs_session         victim;
    lhs_session         bystander;
    lhs_part_model      pm = env.parts[VICTIM];
    virtual lhs_part_if vif = pm.vif;
    string              where = point_name(point);
    int unsigned        bystander_shifts;
    bit                 reached;
    logic [31:0]        v;

    // Bystander shifting throughout
    bystander = plain_session(BYSTANDER, 40, 30, 8, CAPTURE_HALF);
    env.launch(bystander);
    wait_shifts_of(BYSTANDER, 10, reached);

    env.apb.wr(lhs_env::R_IRQ_STATUS, 32'hff);
    env.apb.wr(lhs_env::R_FAULT_STATUS, 32'hf);

    // A session that is live while the sequencer waits in ACK_WAIT with
    // its request low (PAR-2) starts from a RELEASE whose acknowledge stays up
    if (point == POR_IN_ACK_WAIT) begin
      check_release(VICTIM, "ACK_WAIT after RELEASE", 1'b1);
    end

    victim = plain_session(VICTIM, 10, 4, 4, CAPTURE_FULL);
    victim.want_status = in_release(point) ? STATUS_PASS : STATUS_INVALID_STATE;
    env.launch(victim);

    // Reach the point
    case (point)
      POR_IN_RESET: begin
        wait_entry(VICTIM, POR_IN_RESET, 200000, reached);
        repeat (tb_range(0, RESET_EDGES - 2)) @(posedge vif.clk_i);
      end
      POR_IN_UNCLAMP: begin
        wait_entry(VICTIM, POR_IN_RESET, 200000, reached);
        wait_entry(VICTIM, POR_IN_UNCLAMP, 100, reached);
        repeat (tb_range(0, STATE_EDGES - 2)) @(posedge vif.clk_i);
      end
      POR_IN_UNQUIESCE: begin
        wait_entry(VICTIM, POR_IN_RESET, 200000, reached);
        wait_entry(VICTIM, POR_IN_UNQUIESCE, 100, reached);
        repeat (tb_range(0, STATE_EDGES - 2)) @(posedge vif.clk_i);
      end
      POR_IN_ACK_WAIT_END: begin
        wait_level(VICTIM, "part_reset", 1'b1, 200000, reached);
        pm.qdrop_countdown = ACK_HOLD_CYCLES;
        wait_level(VICTIM, "quiesce_req", 1'b0, 100, reached);
        wait_iso_reported(VICTIM, ISO_ACK_WAIT, ROW_RUNNING, where);
        repeat (tb_range(0, 40)) @(posedge vif.clk_i);
      end
      default: begin
        wait_iso_reported(VICTIM, ISO_ACK_WAIT, ROW_STARTING, where);
        repeat (2000) @(posedge env.sys.clk_i);
        env.apb.rd(lhs_env::R_PART_STATUS + 12'(VICTIM * 4), v);
        tb_check(v[2:0] == ROW_STARTING && v[7:4] == ISO_ACK_WAIT,
                 $sformatf("PAR-2: PART_STATUS %08h with the acknowledge still up, row STARTING and ISO 8 expected",
                           v));
      end
    endcase
    tb_check(vif.scan_en === 1'b0, $sformatf("PAR-5: scan enable high in %s", where));
    tb_check(victim.t_record == 0,
             $sformatf("the victim's session ended before the power-on reset in %s, test set-up", where));
    tb_check(bystander.t_record == 0 && env.parts[BYSTANDER].running,
             $sformatf("the bystander's session ended before the power-on reset in %s, test set-up", where));
    tb_info($sformatf("%s: power-on reset of partition %0d in %s", name, VICTIM, where));

    // Pulse, then the acknowledge falls as it would after any request
    bystander_shifts = env.parts[BYSTANDER].shifts[0];
    pulse_por(VICTIM, tb_range(3, 30), point);
    pm.qdrop_countdown = 0;

    // PAR-9: in the release sequence every window has been compared, so
    // the session ends with DONE and the partition is left idle. Before it
    // the session is aborted and the partition held.
    if (in_release(point)) begin
      check_released_idle(victim, where);
    end else begin
      wait_held_outputs(VICTIM, 16, where);
    end
    tb_check(env.parts[BYSTANDER].shifts[0] > bystander_shifts,
             $sformatf("PAR-9: partition %0d stopped shifting after the power-on reset of partition %0d (%s)",
                       BYSTANDER, VICTIM, where));
    if (!in_release(point)) begin
      wait_record(victim, where);
      check_aborted(victim, where);
      if (vif.part_reset === 1'b1) begin
        check_release(VICTIM, where);
      end else begin
        tb_error($sformatf("PAR-6: partition %0d not held after the power-on reset in %s, so no RELEASE is checked",
                           VICTIM, where));
      end
    end
    env.wait_records(1000000);
    tb_check(bystander.seen_status == STATUS_PASS,
             $sformatf("the bystander's session ended with status %0d beside the power-on reset in %s",
                       bystander.seen_status, where));
  endtask

  function bit in_release(lhs_por_point_e point);
    return point inside {POR_IN_RESET, POR_IN_UNCLAMP, POR_IN_UNQUIESCE, POR_IN_ACK_WAIT_END};
  endfunction

  // PAR-9, PAR-27: a power-on reset in the release sequence leaves the
  // sequencer in IDLE, the session ends with its record and DONE, and no
  // fault is raised
  task check_released_idle(lhs_session s, string where);
    virtual lhs_part_if vif = env.parts[s.part].vif;
    logic [31:0] v;
    int unsigned bad = 0;
    repeat (200) begin
      @(posedge vif.clk_i);
      if (vif.quiesce_req !== 1'b0 || vif.clamp !== 1'b0 || vif.part_reset !== 1'b0 || vif.scan_en !== 1'b0
          || vif.capture_full !== 1'b0 || vif.capture_half !== 1'b0) begin
        bad++;
      end
    end
    tb_check(bad == 0, $sformatf("PAR-9: partition %0d sequencing outputs high in %0d of 200 cycles after its power-on reset in %s",
                                 s.part, bad, where));
    wait_record(s, where);
    tb_check(s.seen_status == STATUS_PASS,
             $sformatf("PAR-9, PAR-27: session of partition %0d ended with status %0d after the power-on reset in %s, DONE with PASS expected",
                       s.part, s.seen_status, where));
    repeat (4) @(posedge env.sys.clk_i);
    env.apb.rd(lhs_env::R_FAULT_STATUS, v);
    tb_check(v[3:0] === 4'b0000,
             $sformatf("PAR-9: FAULT_STATUS %01h after the power-on reset in %s, none expected", v[3:0], where));
    env.apb.rd(lhs_env::R_PART_STATUS + 12'(s.part * 4), v);
    tb_check(v[2:0] == ROW_IDLE && v[3] === 1'b0 && v[7:4] == ISO_IDLE && v[12] === 1'b1,
             $sformatf("SES-11: PART_STATUS %08h after the power-on reset in %s, row IDLE, not held, ISO 0 and link up expected",
                       v, where));
    env.apb.rd(lhs_env::R_PART_TOKENS + 12'(s.part * 4), v);
    tb_check(v[12:0] == '0, $sformatf("PART_TOKENS %0d after the session ended (%s)", v[12:0], where));
    env.apb.rd(lhs_env::R_HELD, v);
    tb_check(v[s.part] === 1'b0, $sformatf("PAR-9: HELD %06h after the power-on reset in %s", v[23:0], where));
  endtask

  // Sequencing outputs and acknowledge of each point, at the partition's
  // pins. CLAMP, READY and UNCLAMP show the same pins, so CLAMP is told from
  // READY by the edges counted from its entry.
  function bit pins_at(int unsigned p, lhs_por_point_e point);
    virtual lhs_part_if vif = env.parts[p].vif;
    logic [3:0]         pins = {vif.quiesce_req, vif.clamp, vif.part_reset, vif.quiesce_ack};
    case (point)
      POR_IN_QUIESCE:      return pins === 4'b1000;
      POR_IN_CLAMP,
      POR_IN_READY,
      POR_IN_SHIFT,
      POR_IN_UNCLAMP:      return pins === 4'b1101;
      POR_IN_RESET:        return pins === 4'b1111;
      POR_IN_UNQUIESCE:    return pins === 4'b1001;
      POR_IN_ACK_WAIT_END,
      POR_IN_ACK_WAIT:     return pins === 4'b0001;
      default:             return 1'b0;
    endcase
  endfunction

  // PART_STATUS shows the sequencer state reported by the engine and the
  // session's row state. The acknowledge is held, so ACK_WAIT lasts.
  task wait_iso_reported(int unsigned p, iso_state_e iso, row_state_e row, string where);
    logic [31:0] v;
    int unsigned n = 0;
    do begin
      repeat (10) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_PART_STATUS + 12'(p * 4), v);
      n++;
    end while (!(v[7:4] == iso && v[2:0] == row) && n < 500);
    tb_check(v[7:4] == iso && v[2:0] == row,
             $sformatf("PART_STATUS %08h before the power-on reset in %s, ISO %0d and row %0d expected", v, where,
                       iso, row));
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
    wait_level(p, which, 1'b1, max_cycles, reached);
  endtask

  // Returns just after the edge that enters the point, with the outputs of
  // that edge settled. A read straight after the edge would still show the
  // state before it.
  task wait_entry(int unsigned p, lhs_por_point_e point, int unsigned max_cycles, output bit reached);
    virtual lhs_part_if vif = env.parts[p].vif;
    int unsigned n = 0;
    reached = 1'b0;
    while (!reached && n < max_cycles) begin
      @(posedge vif.clk_i);
      #(SETTLE_PS);
      n++;
      reached = pins_at(p, point);
    end
    tb_check(reached, $sformatf("partition %0d never entered %s", p, point_name(point)));
  endtask

  task wait_level(int unsigned p, string which, bit level, int unsigned max_cycles, output bit reached);
    virtual lhs_part_if vif = env.parts[p].vif;
    int unsigned n = 0;
    logic        pin;
    reached = 1'b0;
    while (!reached && n < max_cycles) begin
      @(posedge vif.clk_i);
      n++;
      case (which)
        "clamp":      pin = vif.clamp;
        "part_reset": pin = vif.part_reset;
        default:      pin = vif.quiesce_req;
      endcase
      reached = pin === level;
    end
    tb_check(reached, $sformatf("partition %0d: %s never %s", p, which, level ? "rose" : "fell"));
  endtask

  // RST-4, PAR-9: every sequencing output and every enable low in every
  // cycle of the pulse. The engine reset stays high throughout.
  task pulse_por(int unsigned p, int unsigned cycles, lhs_por_point_e point);
    virtual lhs_part_if vif = env.parts[p].vif;
    string       where = point_name(point);
    int unsigned bad = 0;
    @(posedge vif.clk_i);
    #(SETTLE_PS);

    // The state the pulse lands in
    tb_check(pins_at(p, point),
             $sformatf("partition %0d sequencing outputs req %b clamp %b reset %b ack %b at the power-on reset do not show %s, test set-up",
                       p, vif.quiesce_req, vif.clamp, vif.part_reset, vif.quiesce_ack, where));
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
      tb_info($sformatf("%s: HELD %0d cycles after the power-on reset in %s ended", name, n, where));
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
    if (!found) begin
      return;
    end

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
  // the request 4 cycles after that. With ack_held the partition keeps its
  // acknowledge up, so the sequencer is left waiting in ACK_WAIT.
  task check_release(int unsigned p, string where, bit ack_held = 1'b0);
    virtual lhs_part_if vif = env.parts[p].vif;
    longint unsigned t_reset;
    longint unsigned t_clamp;
    longint unsigned t_req;
    longint unsigned n = 0;
    logic [31:0]     v;
    iso_state_e      want_iso = ack_held ? ISO_ACK_WAIT : ISO_IDLE;
    if (ack_held) begin
      tb_check(vif.quiesce_ack === 1'b1,
               $sformatf("acknowledge low before RELEASE after the power-on reset in %s, test set-up", where));
      env.parts[p].qdrop_countdown = ACK_HOLD_CYCLES;
    end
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
    end while ((v[3] !== 1'b0 || v[7:4] != want_iso) && n < 100);
    tb_check(v[3] === 1'b0 && v[7:4] == want_iso,
             $sformatf("SES-17: PART_STATUS %08h after RELEASE (%s), not held and ISO %0d expected", v, where,
                       want_iso));
  endtask

  // ===========================================================================
  // Seed credits across the end of a session
  // ===========================================================================

  // A reseeded session is aborted while its seed words are still arriving,
  // then the next session of the partition needs more than its 512 seed
  // credits. Its acknowledge is slow, so the ring is full before READY and
  // one stray credit would send a word that the ring cannot take.
  task run_seed_credit();
    lhs_part_model pm = env.parts[CREDIT_PART];
    pm.qack_min = 3500;
    pm.qack_max = 4000;
    for (int unsigned r = 0; r < 8; r++) begin
      lhs_session  first = reseeded_session(CREDIT_PART);
      lhs_session  next;
      logic [31:0] v;
      int unsigned delay;
      int unsigned words;
      bit          held;
      bit          reached;

      // First session, aborted near its first seed words or while shifting
      first.want_status  = STATUS_SOFTWARE_ABORT;
      env.sb.check_loads = 1'b0;
      env.launch(first);
      if (r < 6) begin
        wait_seed_read(first);
        delay = r * 8 + tb_range(0, 7);
        repeat (delay) @(posedge env.sys.clk_i);
        tb_info($sformatf("seed_credit: round %0d, abort %0d cycles after the first seed read", r, delay));
      end else begin
        delay = tb_range(20, 1000);
        wait_shifts_of(CREDIT_PART, delay, reached);
        tb_info($sformatf("seed_credit: round %0d, abort after %0d shifts", r, delay));
      end
      env.sw_abort(CREDIT_PART);
      env.wait_records(1000000);
      tb_check(first.seen_status == STATUS_SOFTWARE_ABORT,
               $sformatf("SES-13: the aborted session ended with status %0d in round %0d", first.seen_status, r));

      // Held only when START had reached the engine (SES-13)
      env.apb.rd(lhs_env::R_HELD, v);
      held = v[CREDIT_PART] === 1'b1;
      if (held) begin
        env.sw_release(CREDIT_PART);
        wait_not_held(CREDIT_PART, r);
      end

      // Next session. Before its first load it may have asked for 512 words
      // and the one that went on into the prefetch register (MEM-5, DP-9).
      env.sb.check_loads = 1'b1;
      next = reseeded_session(CREDIT_PART);
      env.launch(next);
      wait_port(CREDIT_PART, "clamp", 200000, reached);
      words = seed_words_read(next);
      tb_check(words <= SEED_DEPTH + 1,
               $sformatf("MEM-5, DP-9: %0d seed words read before the first load in round %0d, at most %0d credited",
                         words, r, SEED_DEPTH + 1));
      tb_check(words == SEED_DEPTH + 1,
               $sformatf("%0d seed words read before the first load in round %0d, the ring was not full, test set-up",
                         words, r));
      tb_info($sformatf("seed_credit: round %0d, first session %s, %0d seed words read before the next session's first load",
                        r, held ? "held" : "ended before START", words));
      env.wait_records(4000000);
      tb_check(next.seen_status == STATUS_PASS,
               $sformatf("DP-9: the session after the abort ended with status %0d in round %0d",
                         next.seen_status, r));
      tb_check(next.seen_loads.size() == CREDIT_PATTERNS,
               $sformatf("%0d loads seen in round %0d, %0d expected", next.seen_loads.size(), r, CREDIT_PATTERNS));
    end
  endtask

  function lhs_session reseeded_session(int unsigned p);
    lhs_session s = plain_session(p, 2, 8, 4, CAPTURE_FULL);
    s.pattern_count = PATTERN_W'(CREDIT_PATTERNS);
    s.window_exp    = WINDOW_EXP_W'(4);
    s.reseed        = 1'b1;
    s.dead_before   = '0;
    s.dead_after    = '0;
    s.size_arrays();
    return s;
  endfunction

  function int unsigned seed_words_read(lhs_session s);
    int unsigned words = 0;
    foreach (s.seeds[i]) begin
      words += env.axi.times_read(s.seed_addr + 32'(i * 8));
    end
    return words;
  endfunction

  // The first AXI read of the session's seed block
  task wait_seed_read(lhs_session s);
    int unsigned n = 0;
    while (env.axi.times_read(s.seed_addr) == 0 && n < 200000) begin
      @(posedge env.sys.clk_i);
      n++;
    end
    tb_check(env.axi.times_read(s.seed_addr) != 0,
             $sformatf("the seeds of session %0d were never read, test set-up", s.id));
  endtask

  task wait_not_held(int unsigned p, int unsigned round);
    logic [31:0] v;
    int unsigned n = 0;
    do begin
      repeat (100) @(posedge env.sys.clk_i);
      env.apb.rd(lhs_env::R_HELD, v);
      n++;
    end while (v[p] !== 1'b0 && n < 200);
    tb_check(v[p] === 1'b0, $sformatf("SES-17: partition %0d still held after RELEASE in round %0d", p, round));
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
  if (!(name inside {"por_quiesce", "por_release", "por_ack_wait", "budget_level", "seed_credit"})) begin
    return lhs_cover_test(name, env);
  end
  t = new(env, name);
  return t;
endfunction

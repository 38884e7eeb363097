// =============================================================================
// lhs_tb_scoreboard.svh
// Record, signature and chain-load checks against the model
// =============================================================================

// ===========================================================================
// Memory session as seen at its partition's ports
// ===========================================================================

// The memory port of one memory session up to the fall of mem_en_o, which an
// abort or an engine reset brings at once (MBS-17, MBS-4). Cycles are those
// of the collar. Budget events are counted from t_open to t_stop.
class lhs_mem_scope;
  lhs_session      s;
  time             t_open;
  bit              stopped;
  time             t_stop;
  longint unsigned stop_cycle;
  longint unsigned ops;
  int unsigned     writes;
  longint unsigned last_op;
  int              throttles = -1;
endclass

class lhs_scoreboard;

  // Cover points, sampled once per record
  lhs_session      cov_s;
  lhs_record_t     cov_r;

  covergroup cg_record;
    cp_status: coverpoint cov_r.status {
      bins pass     = {STATUS_PASS};
      bins fail     = {STATUS_FAIL};
      bins bad_desc = {STATUS_BAD_DESCRIPTOR};
      bins axi_err  = {STATUS_AXI_ERROR};
      bins timeout  = {STATUS_QUIESCE_TIMEOUT};
      bins sw_abort = {STATUS_SOFTWARE_ABORT};
      bins eng_rst  = {STATUS_ENGINE_RESET};
    }
    cp_len: coverpoint cov_s.chain_len {
      bins one   = {1};
      bins two   = {2};
      bins short = {[3:16]};
      bins mid   = {[17:255]};
      bins long  = {[256:1023]};
      bins max   = {1024};
    }
    cp_order: coverpoint cov_s.order;
    cp_mode:  coverpoint cov_s.mode;
    cp_mask:  coverpoint cov_s.mask_mode {
      bins none   = {MASK_NONE};
      bins memory = {MASK_MEMORY};
      bins prpg   = {MASK_PRPG};
    }
    cp_reseed: coverpoint cov_s.reseed;
    cp_flush:  coverpoint cov_s.flush;
    cp_div:    coverpoint cov_s.target_div {
      bins div[] = {[DIV_MIN:DIV_MAX]};
    }
    cp_stalls: coverpoint (cov_r.stalls != 0);
    cp_throttles: coverpoint (cov_r.throttles != 0);
    x_order_mode: cross cp_order, cp_mode;
    x_mask_reseed: cross cp_mask, cp_reseed;
  endgroup

  // Launch kinds, sampled once per logic record that ran
  covergroup cg_launch;
    cp_launch: coverpoint cov_s.launch {
      bins loc = {LAUNCH_LOC};
      bins los = {LAUNCH_LOS};
    }
    cp_launch_order: coverpoint {cov_s.launch, cov_s.order} {
      bins loc_full      = {{LAUNCH_LOC, CAPTURE_FULL}};
      bins loc_half      = {{LAUNCH_LOC, CAPTURE_HALF}};
      bins loc_full_half = {{LAUNCH_LOC, CAPTURE_FULL_HALF}};
      bins loc_half_full = {{LAUNCH_LOC, CAPTURE_HALF_FULL}};
      bins los_full      = {{LAUNCH_LOS, CAPTURE_FULL}};
      bins los_half      = {{LAUNCH_LOS, CAPTURE_HALF}};
      bins los_full_half = {{LAUNCH_LOS, CAPTURE_FULL_HALF}};
    }
    cp_launch_mode: coverpoint cov_s.mode;
    cp_launch_mask: coverpoint cov_s.mask_mode {
      bins none   = {MASK_NONE};
      bins memory = {MASK_MEMORY};
      bins prpg   = {MASK_PRPG};
    }
    cp_launch_reseed: coverpoint cov_s.reseed;
    cp_launch_stalls: coverpoint (cov_r.stalls != 0);
    cp_launch_throttles: coverpoint (cov_r.throttles != 0);
    x_launch_mode: cross cp_launch, cp_launch_mode;
    x_launch_mask_reseed: cross cp_launch, cp_launch_mask, cp_launch_reseed;
    x_launch_stalls: cross cp_launch, cp_launch_stalls;
    x_launch_throttles: cross cp_launch, cp_launch_throttles;
  endgroup

  // LOS with ORDER HALF_FULL refused before the partition moved
  covergroup cg_los_refused;
    cp_los_refused: coverpoint cov_r.status {
      bins bad_desc = {STATUS_BAD_DESCRIPTOR};
    }
  endgroup

  // Memory records and memory session records
  lhs_mem_record_t      cov_m;
  lhs_mem_sess_record_t cov_ms;

  covergroup cg_mem_record;
    cp_mem_outcome: coverpoint cov_m.outcome {
      bins pass         = {MEM_PASS};
      bins repaired     = {MEM_REPAIRED};
      bins unrepairable = {MEM_UNREPAIRABLE};
      bins fail         = {MEM_FAIL};
    }
    cp_mem_reruns: coverpoint cov_m.reruns {
      bins none = {0};
      bins some = {[1:4]};
    }
    cp_mem_bad_spares: coverpoint (cov_m.bad_spares != 0);
    cp_mem_fail_count: coverpoint cov_m.fail_count {
      bins none     = {0};
      bins some     = {[1:65534]};
      bins saturate = {16'hffff};
    }
    cp_mem_fail_background: coverpoint cov_m.fail_background iff (cov_m.fail_count != 0);
    x_mem_outcome_reruns: cross cp_mem_outcome, cp_mem_reruns;
  endgroup

  covergroup cg_mem_session;
    cp_mem_status: coverpoint cov_ms.status {
      bins pass     = {STATUS_PASS};
      bins fail     = {STATUS_FAIL};
      bins bad_desc = {STATUS_BAD_DESCRIPTOR};
      bins axi_err  = {STATUS_AXI_ERROR};
      bins timeout  = {STATUS_QUIESCE_TIMEOUT};
      bins sw_abort = {STATUS_SOFTWARE_ABORT};
      bins eng_rst  = {STATUS_ENGINE_RESET};
    }
    cp_mem_tested: coverpoint cov_ms.tested {
      bins none = {0};
      bins one  = {1};
      bins some = {[2:15]};
      bins all  = {16};
    }
    cp_mem_unverified: coverpoint cov_ms.unverified_valid;
    cp_mem_throttles: coverpoint (cov_ms.throttles != 0);
  endgroup

  // Fault classes, backgrounds and address orders
  typedef enum int {
    MEM_FAULT_STUCK,
    MEM_FAULT_TRANSITION,
    MEM_FAULT_COUPLING_INV,
    MEM_FAULT_COUPLING_IDEM,
    MEM_FAULT_DECODER,
    MEM_FAULT_ROW,
    MEM_FAULT_IO,
    MEM_FAULT_NEW_SPARE,
    MEM_FAULT_PRIOR_SPARE
  } mem_fault_class_e;

  localparam int unsigned MEM_FAULT_CLASSES = 9;

  mem_fault_class_e cov_fault;
  background_e      cov_background;
  bit               cov_row_fast;

  covergroup cg_mem_fault;
    cp_mem_fault_class: coverpoint cov_fault {
      bins stuck_at      = {MEM_FAULT_STUCK};
      bins transition    = {MEM_FAULT_TRANSITION};
      bins coupling_inv  = {MEM_FAULT_COUPLING_INV};
      bins coupling_idem = {MEM_FAULT_COUPLING_IDEM};
      bins decoder       = {MEM_FAULT_DECODER};
      bins row           = {MEM_FAULT_ROW};
      bins io            = {MEM_FAULT_IO};
      bins new_spare     = {MEM_FAULT_NEW_SPARE};
      bins prior_spare   = {MEM_FAULT_PRIOR_SPARE};
    }
  endgroup

  covergroup cg_mem_algorithm;
    cp_mem_background: coverpoint cov_background {
      bins solid        = {BG_SOLID};
      bins checkerboard = {BG_CHECKER};
      bins row          = {BG_ROW};
      bins column       = {BG_COLUMN};
    }
    cp_mem_order: coverpoint cov_row_fast {
      bins column_fast = {1'b0};
      bins row_fast    = {1'b1};
    }
  endgroup

  lhs_session      pending[NUM_PART][$];
  lhs_session      done[$];
  lhs_part_model   parts[NUM_PART];
  lhs_axi_mem      axi;
  lhs_record_t     failed[$];
  logic [3:0]      last_tag[NUM_PART];
  int unsigned     failed_slot[$];
  lhs_record_t     lost[$];
  int unsigned     lost_slot[$];
  int unsigned     records_checked;
  int unsigned     records_of[NUM_PART];
  int unsigned     loads_checked;
  int unsigned     unexpected;
  bit              check_loads;
  bit              rate_changes;
  bit              strict_timing;

  bit              lost_mem[int unsigned];
  int unsigned     mem_records_checked;
  int unsigned     mem_sessions_checked;
  int unsigned     repair_words_checked;
  lhs_mem_sess_record_t last_mem_sess[NUM_PART];
  bit              mem_sessions;

  // Port scopes of memory sessions, engine resets in collar cycles, and
  // the times of budget falls and commits, each of which may cut
  lhs_mem_scope    scopes[$];
  longint unsigned reset_cycles[NUM_PART][$];
  time             cut_times[$];

  function new();
    cg_record      = new();
    cg_mem_record  = new();
    cg_mem_session = new();
    cg_mem_fault   = new();
    cg_mem_algorithm = new();
    cg_launch      = new();
    cg_los_refused = new();
    check_loads  = 1'b1;
    foreach (last_tag[p]) begin
      last_tag[p] = '0;
    end
    strict_timing = 1'b1;
  endfunction

  function void expect_session(lhs_session s);
    pending[s.part].push_back(s);
  endfunction

  function int unsigned outstanding();
    int unsigned n = 0;
    foreach (pending[p]) begin
      n += pending[p].size();
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  function void check_record(lhs_record_t rec, logic [31:0] addr, int unsigned slot);
    lhs_session s;
    string      who;

    if (rec.part < NUM_PART && pending[rec.part].size() == 0 && parts[rec.part].template_runs.size() != 0) begin
      pending[rec.part].push_back(parts[rec.part].template_runs.pop_front());
    end
    if (rec.part >= NUM_PART || pending[rec.part].size() == 0) begin
      unexpected++;
      tb_error($sformatf("record at 0x%08h for partition %0d with status %0d matches no session",
                         addr, rec.part, rec.status));
      return;
    end
    if (pending[rec.part][0].is_memory() || rec[5]) begin
      check_mem_record(rec, addr, slot);
      return;
    end
    s = pending[rec.part].pop_front();
    records_of[rec.part]++;
    if (!s.started) begin
      lhs_part_model pm = parts[rec.part];
      for (int i = 0; i < pm.sess_q.size(); i++) begin
        if (pm.sess_q[i] == s) begin
          pm.sess_q.delete(i);
          break;
        end
      end
    end
    s.t_record = $time;
    done.push_back(s);
    records_checked++;
    who = $sformatf("record of session %0d (%s)", s.id, s.describe());

    s.seen_status = rec.status;
    cov_s = s;
    cov_r = rec;
    cg_record.sample();
    if (rec.status inside {STATUS_PASS, STATUS_FAIL}) begin
      cg_launch.sample();
    end
    if (s.los_refused()) begin
      cg_los_refused.sample();
      tb_check(!s.started, $sformatf("%s: SES-7 partition requested for a refused LOS session", who));
    end

    // Section 7.6: LAUNCH comes from the command for every status
    tb_check(rec.launch == s.stored_launch(),
             $sformatf("%s: record LAUNCH %0d, command %0d", who, rec.launch, s.stored_launch()));
    if (s.abort_ok && rec.status == STATUS_SOFTWARE_ABORT) begin
      s.exp_status = STATUS_SOFTWARE_ABORT;
    end
    if (s.reset_ok && rec.status == STATUS_ENGINE_RESET) begin
      s.exp_status = STATUS_ENGINE_RESET;
    end
    tb_check(rec.status == s.exp_status,
             $sformatf("%s: status %0d, expected %0d", who, rec.status, s.exp_status));
    if (rec.status != STATUS_PASS) begin
      failed.push_back(rec);
      failed_slot.push_back(slot);
    end
    tb_check(rec.tag == last_tag[rec.part] + 4'd1,
             $sformatf("%s: SES-2 tag %0d, expected %0d", who, rec.tag, last_tag[rec.part] + 4'd1));
    last_tag[rec.part] = rec.tag;
    if (!(rec.status inside {STATUS_PASS, STATUS_FAIL})) begin
      lhs_record_t z = rec;
      z.part   = '0;
      z.status = STATUS_PASS;
      z.tag    = '0;
      z.launch = LAUNCH_LOC;
      tb_check(z == '0, $sformatf("%s: SES-18 record with status %0d has engine fields set: %h", who,
                                  rec.status, rec));
    end
    if (s.exp_status inside {STATUS_PASS, STATUS_FAIL}) begin
      tb_check(s.started && s.ended,
               $sformatf("%s: partition never saw the session's quiesce request rise and fall", who));
      tb_check(rec.pass == (s.exp_status == STATUS_PASS),
               $sformatf("%s: pass bit %0d", who, rec.pass));
      tb_check(rec.patterns == s.pattern_count,
               $sformatf("%s: patterns %0d, expected %0d", who, rec.patterns, s.pattern_count));
      tb_check(rec.flush_run == s.flush,
               $sformatf("%s: flush_run %0d, expected %0d", who, rec.flush_run, s.flush));
      // Section 9.7: a session without the flush reads FLUSH_PASS 0 and FLUSH_CHAIN 0
      tb_check(rec.flush_pass == (s.flush && s.exp_flush_pass),
               $sformatf("%s: flush_pass %0d, expected %0d", who, rec.flush_pass,
                         s.flush && s.exp_flush_pass));
      tb_check(rec.flush_chain == s.exp_flush_chain,
               $sformatf("%s: flush_chain %0d, expected %0d", who, rec.flush_chain, s.exp_flush_chain));
      tb_check(rec.windows == PATTERN_W'(s.exp_windows.size()),
               $sformatf("%s: windows %0d, expected %0d", who, rec.windows, s.exp_windows.size()));
      if (s.corrupt_window < 0) begin
        tb_check(rec.fail_window == NO_FAIL_WINDOW,
                 $sformatf("%s: fail_window %0d, expected none", who, rec.fail_window));
      end else begin
        tb_check(rec.fail_window == PATTERN_W'(s.corrupt_window),
                 $sformatf("%s: fail_window %0d, expected %0d", who, rec.fail_window,
                           s.corrupt_window));
      end
      tb_check(rec.signature == s.exp_signature,
               $sformatf("%s: signature %016h, model %016h", who, rec.signature, s.exp_signature));
      check_cycles(s, rec, who);
      // Throttles come from a cut, a stall or a reservation (TOK-25, TOK-27)
      if (!rate_changes && rec.stalls == 0 && !s.reserve_seen) begin
        tb_check(rec.throttles == 0,
                 $sformatf("%s: %0d throttles without a cut, stall or reservation", who, rec.throttles));
      end
      if (check_loads) begin
        check_chain_loads(s, who);
      end
      check_shifts(s, who);
      check_windows(s, who);
      check_sequencer(s, who);
      if (!s.reused) begin
        check_reads(s, who);
      end
    end
  endfunction

  // MEM-2, MEM-3: every word of the program read exactly once
  function void check_reads(lhs_session s, string who);
    int unsigned words = 0;
    int unsigned bad   = 0;
    for (int w = 0; w < DESC_WORDS; w++) begin
      words++;
      bad += (axi.times_read(s.desc_addr + 32'(w * 8)) != 1);
    end
    if (s.mask_mode == MASK_MEMORY) begin
      for (int w = 0; w < MASK_BEATS * int'(s.mask_count); w++) begin
        words++;
        bad += (axi.times_read(s.mask_addr + 32'(w * 8)) != 1);
      end
    end
    foreach (s.seeds[i]) begin
      words++;
      bad += (axi.times_read(s.seed_addr + 32'(i * 8)) != 1);
    end
    foreach (s.expected[i]) begin
      words++;
      bad += (axi.times_read(s.expect_addr + 32'(i * 8)) != 1);
    end
    tb_check(bad == 0, $sformatf("%s: %0d of %0d program words not read exactly once", who, bad, words));
  endfunction

  // Section 6.6: one RAS_SESSION report per record that did not pass
  function void check_ras(lhs_ras_sink ras);
    foreach (failed[i]) begin
      lhs_record_t r = failed[i];
      int          n = 0;
      severity_e   sev;
      case (r.status)
        STATUS_BAD_DESCRIPTOR,
        STATUS_QUIESCE_TIMEOUT: sev = SEV_WARN;
        STATUS_SOFTWARE_ABORT:  sev = SEV_INFO;
        STATUS_INVALID_STATE:   sev = SEV_FATAL;
        default:                sev = SEV_ERROR;
      endcase
      foreach (ras.reports[k]) begin
        lhs_ras_t d = ras.reports[k].data;
        if (d.event_code == RAS_SESSION && d.part == r.part && d.tag == r.tag && d.status == r.status
            && d.info == 12'(failed_slot[i])) begin
          n++;
          tb_check(d.severity == sev, $sformatf("RAS: report for partition %0d status %0d severity %0d, expected %0d",
                                                r.part, r.status, d.severity, sev));
        end
      end
      tb_check(n == 1, $sformatf("RAS: %0d reports for the record of partition %0d with status %0d in slot %0d",
                                 n, r.part, r.status, failed_slot[i]));
    end
    foreach (ras.reports[k]) begin
      if (ras.reports[k].data.event_code == RAS_SESSION && ras.reports[k].data.status == STATUS_PASS) begin
        tb_error("RAS: report for a passing session");
      end
    end

    // MBS-24: memory records raise no report, so the session reports are
    // exactly those of the failed session records
    if (mem_sessions) begin
      int n = 0;
      foreach (ras.reports[k]) begin
        n += (ras.reports[k].data.event_code == RAS_SESSION);
      end
      tb_check(n == failed.size(), $sformatf("MBS-24: %0d RAS_SESSION reports for %0d failed session records", n,
                                             failed.size()));
    end

    // MEM-22: one RAS_RECORD_LOST report of severity ERROR per lost record,
    // none for a lost memory record (MBS-24)
    foreach (lost[i]) begin
      int n = 0;
      if (lost_mem.exists(i)) begin
        foreach (ras.reports[k]) begin
          lhs_ras_t d = ras.reports[k].data;
          n += (d.event_code == RAS_RECORD_LOST && d.part == lost[i].part && d.info == 12'(lost_slot[i]));
        end
        tb_check(n == 0, $sformatf("MBS-24: %0d RAS reports for the lost memory record of partition %0d in slot %0d",
                                   n, lost[i].part, lost_slot[i]));
        continue;
      end
      foreach (ras.reports[k]) begin
        lhs_ras_t d = ras.reports[k].data;
        if (d.event_code == RAS_RECORD_LOST && d.part == lost[i].part && d.tag == lost[i].tag
            && d.info == 12'(lost_slot[i]) && d.severity == SEV_ERROR) begin
          n++;
        end
      end
      tb_check(n == 1, $sformatf("MEM-22: %0d RECORD_LOST reports for partition %0d in slot %0d", n,
                                 lost[i].part, lost_slot[i]));
    end
  endfunction

  // PAR-12, PAR-16, PAR-18: shift periods seen by the partition
  function void check_shifts(lhs_session s, string who);
    int unsigned want = (int'(s.pattern_count) + 1) * int'(s.chain_len);
    int unsigned seen = s.end_shifts - s.base_shifts;
    if (s.flush) begin
      want += int'(s.chain_len) + 4;
    end
    tb_check(seen == want, $sformatf("%s: partition saw %0d shift periods, expected %0d", who, seen, want));
    tb_check(s.end_incomplete == s.base_incomplete,
             $sformatf("%s: PAR-9.2 a shift period ended before group 15 shifted", who));
  endfunction

  // PAR-14: pulses and dead cycles of every capture window
  function void check_windows(lhs_session s, string who);
    lhs_part_model pm = parts[s.part];
    string         letters;
    int            gaps[$];
    int unsigned   n;
    lhs_ref_model::capture_pulses(s.order, letters, gaps);
    n = s.end_windows - s.base_windows;
    tb_check(n == s.pattern_count,
             $sformatf("%s: %0d capture windows at the ports, expected %0d", who, n, s.pattern_count));
    if (s.is_los()) begin
      check_los_windows(s, who);
      return;
    end
    for (int w = s.base_windows; w < s.end_windows; w++) begin
      string seen = pm.pulse_log[w];
      string want = "";
      string loose = "";
      for (int i = 0; i < letters.len(); i++) begin
        int g = gaps[i];
        if (g < 0) begin
          g = s.dead_before;
        end else if (g == 0) begin
          g = 1;
        end
        want = {want, $sformatf("%s%0d,", letters.substr(i, i), g)};
      end
      if (seen != want) begin
        if (strict_timing || !pulses_match(seen, letters, gaps, s.dead_before)) begin
          tb_error($sformatf("%s: window %0d pulses %s, expected %s", who, w - s.base_windows, seen, want));
          break;
        end
      end
      if (w < pm.tail_log.size() && pm.tail_log[w] < s.dead_after + 5) begin
        tb_error($sformatf("%s: window %0d next shift %0d cycles after the last pulse, at least %0d expected",
                           who, w - s.base_windows, pm.tail_log[w], s.dead_after + 5));
        break;
      end
    end
  endfunction

  // PAR-33: a LOS window has its pulses in its first two cycles whatever
  // pauses come, and only its tail may stretch
  function void check_los_windows(lhs_session s, string who);
    lhs_part_model pm   = parts[s.part];
    string         want = lhs_ref_model::los_pulses(s.order);
    for (int w = s.base_windows; w < s.end_windows; w++) begin
      if (pm.pulse_log[w] != want) begin
        tb_error($sformatf("%s: LOS window %0d pulses %s, expected %s", who, w - s.base_windows, pm.pulse_log[w],
                           want));
        break;
      end
      if (w < pm.tail_log.size() && pm.tail_log[w] < s.dead_after + 5) begin
        tb_error($sformatf("%s: LOS window %0d next shift %0d cycles after the last pulse, at least %0d expected",
                           who, w - s.base_windows, pm.tail_log[w], s.dead_after + 5));
        break;
      end
    end
  endfunction

  // Pauses may lengthen the dead cycles and the gap between pairs, never a pair
  function bit pulses_match(string seen, string letters, int gaps[$], int dead_before);
    int k = 0;
    for (int i = 0; i < letters.len(); i++) begin
      int v = 0;
      if (k >= seen.len() || seen.substr(k, k) != letters.substr(i, i)) begin
        return 1'b0;
      end
      k++;
      while (k < seen.len() && seen.substr(k, k) != ",") begin
        v = v * 10 + (seen.getc(k) - "0");
        k++;
      end
      k++;
      if (gaps[i] < 0 && v < dead_before) begin
        return 1'b0;
      end
      if (gaps[i] == 0 && v < 1) begin
        return 1'b0;
      end
      if (gaps[i] > 0 && v != gaps[i]) begin
        return 1'b0;
      end
    end
    return k == seen.len();
  endfunction

  // PAR-3, PAR-5: sequencer timing of a session that ended normally
  function void check_sequencer(lhs_session s, string who);
    lhs_part_model pm = parts[s.part];
    lhs_seq_times  t;
    if (pm.seq_log.size() <= s.base_seq) begin
      tb_error($sformatf("%s: the quiesce request never fell before the record", who));
      return;
    end
    t = pm.seq_log[s.base_seq];
    tb_check(t.clamp_rise == t.ack_seen + 3,
             $sformatf("%s: PAR-3 clamp rose %0d edges after the acknowledge, expected 3", who,
                       longint'(t.clamp_rise) - longint'(t.ack_seen)));
    tb_check(t.first_scan >= t.clamp_rise + 4,
             $sformatf("%s: PAR-3 scan enable %0d edges after the clamp, at least 4 expected", who,
                       longint'(t.first_scan) - longint'(t.clamp_rise)));
    // A power-on reset in the release sequence cuts it short (PAR-9)
    if (t.por_cut) begin
      return;
    end
    tb_check(t.reset_fall - t.reset_rise == 16,
             $sformatf("%s: PAR-5 reset pulse of %0d cycles, expected 16", who,
                       longint'(t.reset_fall) - longint'(t.reset_rise)));
    tb_check(t.clamp_fall - t.reset_fall == 4 && t.req_fall - t.clamp_fall == 4,
             $sformatf("%s: PAR-5 clamp fell %0d and quiesce request %0d cycles after, expected 4 and 4", who,
                       longint'(t.clamp_fall) - longint'(t.reset_fall),
                       longint'(t.req_fall) - longint'(t.clamp_fall)));
  endfunction

  // Shifting alone takes patterns x length shift periods of at least 4 cycles
  function void check_cycles(lhs_session s, lhs_record_t rec, string who);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned shifts;
    shifts = longint'(s.pattern_count + 1) * longint'(s.chain_len);
    if (s.flush) begin
      shifts += longint'(s.chain_len) + 4;
    end
    lo = shifts * DIV_MIN;
    hi = shifts * DIV_MAX * 64 + 100000;
    tb_check(rec.cycles >= lo && rec.cycles <= hi,
             $sformatf("%s: cycles %0d outside %0d..%0d", who, rec.cycles, lo, hi));
  endfunction

  // Every load seen by the partition model against the model's stimulus
  function void check_chain_loads(lhs_session s, string who);
    int unsigned   n;
    n = s.seen_loads.size();
    tb_check(n == s.exp_loads.size(),
             $sformatf("%s: partition saw %0d pattern loads, model %0d", who, n, s.exp_loads.size()));
    for (int unsigned k = 0; k < n && k < s.exp_loads.size(); k++) begin
      logic [255:0] seen[] = s.seen_loads[k];
      int           bad = -1;
      for (int i = 0; i < int'(s.chain_len); i++) begin
        if (seen[i] !== s.exp_loads[k][i]) begin
          bad = i;
          break;
        end
      end
      loads_checked++;
      if ($test$plusargs("DUMP_LOADS")) begin
        for (int i = 0; i < int'(s.chain_len); i++) begin
          $display("LOAD %0d %0d %064h %064h", k, i, seen[i], s.exp_loads[k][i]);
        end
      end
      if (bad >= 0) begin
        tb_error($sformatf("%s: pattern %0d cell %0d loaded %064h, model %064h", who, k, bad,
                           seen[bad], s.exp_loads[k][bad]));
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Memory sessions
  // ---------------------------------------------------------------------------

  // The records of a memory session are its memory records in memory order,
  // then its session record (MBS-21, section 11.10). A record is a memory
  // record while the model has more results and its bits 11:8 are 0, which
  // a session record after an abort never has (STATUS). A wrong record
  // therefore fails its bit-for-bit comparison either way.
  function void check_mem_record(lhs_record_t rec, logic [31:0] addr, int unsigned slot);
    lhs_session           s = pending[rec.part][0];
    logic [255:0]         raw = rec;
    lhs_mem_record_t      mr = raw;
    int unsigned          n;
    string                who;
    logic [3:0]           tag = last_tag[rec.part] + 4'd1;

    mem_sessions = 1'b1;
    if (!s.is_memory()) begin
      tb_error($sformatf("record at 0x%08h of partition %0d has KIND 1, the session is a logic session (%s)",
                         addr, rec.part, s.describe()));
      void'(pending[rec.part].pop_front());
      done.push_back(s);
      records_checked++;
      return;
    end
    n   = (s.mref != null) ? s.mref.result.size() : 0;
    who = $sformatf("session %0d (%s)", s.id, s.describe());

    if (s.mem_seen < n && raw[11:8] == 4'h0) begin
      lhs_mem_record_t want = s.mref.ring_record(s.mem_seen, rec.part, tag);
      records_checked++;
      mem_records_checked++;
      cov_m = mr;
      cg_mem_record.sample();
      sample_fault_classes(s, mr);
      if (mr !== want) begin
        tb_error($sformatf("%s: memory record %0d at 0x%08h\n  seen  %s\n  model %s", who, s.mem_seen, addr,
                           describe_mem(mr), describe_mem(want)));
      end else begin
        tb_checks++;
      end
      s.mem_seen++;
      if (lost.size() != 0 && lost_slot[$] == slot && lost[$] == rec) begin
        lost_mem[lost.size() - 1] = 1'b1;
      end
      return;
    end
    void'(pending[rec.part].pop_front());
    check_mem_session(s, rec, addr, slot, who);
  endfunction

  // -------------------------------------------------------------------------
  // Fault classes seen in a memory record
  // -------------------------------------------------------------------------

  // A main-array fault counts when the first fail lies on it and PRIOR does
  // not replace its cell. A spare fault counts when PRIOR assigned the spare
  // and the first fail lies in it, or when the record marks the spare bad.
  function void sample_fault_classes(lhs_session s, lhs_mem_record_t mr);
    lhs_mem_model model;
    lhs_repair_t  prior;
    int unsigned  row;
    int unsigned  n;
    bit           row_spared;
    bit           hit;
    bit           found[MEM_FAULT_CLASSES];

    if (mr.index >= s.mmodels.size() || s.mdesc == null) begin
      return;
    end
    model = s.mmodels[mr.index];
    prior = s.mdesc.entry[mr.index].prior;
    row   = model.row_of(mr.fail_addr);
    row_spared = (prior.row[0].valid && prior.row[0].row == row) ||
                 (prior.row[1].valid && prior.row[1].row == row);
    foreach (found[c]) begin
      found[c] = 1'b0;
    end

    foreach (model.faults[i]) begin
      lhs_mem_fault f = model.faults[i];
      n = f.spare;
      if (f.region == MR_MAIN) begin
        if (mr.fail_count == 0 || row_spared) begin
          continue;
        end
        case (f.kind)
          MF_DECODER: hit = (mr.fail_addr == f.index) || (mr.fail_addr == f.other_index);
          MF_ROW:     hit = f.index == row;
          MF_IO:      hit = mr.fail_bits[f.bit_index] && !io_spared(prior, f.bit_index);
          default:    hit = (mr.fail_addr == f.index) && mr.fail_bits[f.bit_index] &&
                            !io_spared(prior, f.bit_index);
        endcase
        if (hit) begin
          found[fault_class_of(f.kind)] = 1'b1;
        end
      end else if (f.region == MR_SPARE_ROW && n < MEM_SPARES_MAX) begin
        if (prior.row[n].valid) begin
          found[MEM_FAULT_PRIOR_SPARE] |= mr.fail_count != 0 && prior.row[n].row == row;
        end else begin
          found[MEM_FAULT_NEW_SPARE] |= mr.bad_spares[n];
        end
      end else if (f.region == MR_SPARE_IO && n < MEM_SPARES_MAX) begin
        if (prior.io[n].valid) begin
          found[MEM_FAULT_PRIOR_SPARE] |= mr.fail_count != 0 && !row_spared &&
                                          mr.fail_bits[prior.io[n].bit_index];
        end else begin
          found[MEM_FAULT_NEW_SPARE] |= mr.bad_spares[2+n];
        end
      end
    end

    foreach (found[c]) begin
      if (found[c]) begin
        cov_fault = mem_fault_class_e'(c);
        cg_mem_fault.sample();
      end
    end
  endfunction

  static function bit io_spared(lhs_repair_t prior, int unsigned bit_index);
    return (prior.io[0].valid && prior.io[0].bit_index == bit_index) ||
           (prior.io[1].valid && prior.io[1].bit_index == bit_index);
  endfunction

  static function mem_fault_class_e fault_class_of(lhs_mem_fault_e kind);
    case (kind)
      MF_STUCK:         return MEM_FAULT_STUCK;
      MF_TRANSITION:    return MEM_FAULT_TRANSITION;
      MF_COUPLING_INV:  return MEM_FAULT_COUPLING_INV;
      MF_COUPLING_IDEM: return MEM_FAULT_COUPLING_IDEM;
      MF_DECODER:       return MEM_FAULT_DECODER;
      MF_ROW:           return MEM_FAULT_ROW;
      default:          return MEM_FAULT_IO;
    endcase
  endfunction

  function string describe_mem(lhs_mem_record_t r);
    return $sformatf("part %0d kind %0d tag %0d id %0d index %0d %s fails %0d at %0h e%0d o%0d bg%0d bits %016h reruns %0d bad %04b repair %012h rsv %h/%h/%h/%h/%h/%h",
                     r.part, r.kind, r.tag, r.id, r.index, r.outcome.name(), r.fail_count, r.fail_addr,
                     r.fail_element, r.fail_op, r.fail_background, r.fail_bits, r.reruns, r.bad_spares,
                     r.repair, r.reserved0d, r.reserved0c, r.reserved0b, r.reserved0, r.reserved1,
                     r.reserved3);
  endfunction

  function string describe_mem_sess(lhs_mem_sess_record_t r);
    logic [255:0] raw = r;
    return $sformatf("part %0d kind %0d status %0d tag %0d pass %0d first_not_pass %0d/%0d tested %0d repaired %0d unrepairable %0d failed %0d cycles %0d throttles %0d stalls %0d unverified %0d/%0d/%012h written %0d beats %016h %016h %016h %016h",
                     r.part, r.kind, r.status, r.tag, r.pass, r.not_pass_valid, r.first_not_pass, r.tested,
                     r.repaired, r.unrepairable, r.failed, r.cycles, r.throttles, r.stalls,
                     r.unverified_valid, r.unverified_index, r.unverified, r.written, raw[255:192],
                     raw[191:128], raw[127:64], raw[63:0]);
  endfunction

  function void check_mem_session(lhs_session s, lhs_record_t rec, logic [31:0] addr, int unsigned slot,
                                  string who);
    logic [255:0]         raw = rec;
    lhs_mem_sess_record_t sr = raw;
    lhs_mem_sess_record_t want;
    repair_msg_t          allowed[$];
    bit                   none_ok;
    bit                   ran;
    string                throttle_rule;
    int unsigned          n = (s.mref != null) ? s.mref.result.size() : 0;

    records_of[rec.part]++;
    records_checked++;
    mem_sessions_checked++;
    s.t_record    = $time;
    s.seen_status = rec.status;
    done.push_back(s);
    cov_ms = sr;
    cg_mem_session.sample();
    if (sr.tested != 0 && s.mdesc != null) begin
      cov_row_fast = s.mdesc.order;
      for (int g = 0; g < NUM_BACKGROUNDS; g++) begin
        if (s.mdesc.backgrounds[g]) begin
          cov_background = background_e'(g);
          cg_mem_algorithm.sample();
        end
      end
    end
    if (!s.started) begin
      lhs_part_model pm = parts[rec.part];
      for (int i = 0; i < pm.sess_q.size(); i++) begin
        if (pm.sess_q[i] == s) begin
          pm.sess_q.delete(i);
          break;
        end
      end
    end
    if (s.abort_ok && rec.status == STATUS_SOFTWARE_ABORT) begin
      s.exp_status = STATUS_SOFTWARE_ABORT;
    end
    if (s.reset_ok && rec.status == STATUS_ENGINE_RESET) begin
      s.exp_status = STATUS_ENGINE_RESET;
    end
    tb_check(rec.status == s.exp_status,
             $sformatf("%s: session record status %0d, expected %0d (%0d memory records seen)", who, rec.status,
                       s.exp_status, s.mem_seen));
    if (rec.status != STATUS_PASS) begin
      failed.push_back(rec);
      failed_slot.push_back(slot);
    end
    tb_check(rec.tag == last_tag[rec.part] + 4'd1,
             $sformatf("%s: SES-2 tag %0d, expected %0d", who, rec.tag, last_tag[rec.part] + 4'd1));
    last_tag[rec.part] = rec.tag;

    // Fields from the model over the memory records written
    ran        = rec.status inside {STATUS_PASS, STATUS_FAIL};
    want       = '0;
    want.part  = rec.part;
    want.kind  = KIND_MEMORY;
    want.status = rec.status;
    want.tag   = rec.tag;
    want.pass  = rec.status == STATUS_PASS;
    if (s.mref != null) begin
      s.mref.session_fields(want, s.mem_seen);
    end
    want.written = MEM_COUNT_W'(s.mem_seen);
    if (ran) begin
      tb_check(s.mem_seen == n, $sformatf("%s: %0d memory records before a session record with status %0d, model %0d",
                                          who, s.mem_seen, rec.status, n));
      want.cycles    = sr.cycles;
      want.throttles = 16'(want_throttles(s, sr.throttles, throttle_rule));
      unverified_set(s, allowed, none_ok);
    end else begin
      check_mem_count(s, rec.status, who);
      unverified_set(s, allowed, none_ok);
      foreach (allowed[i]) begin
        if (sr.unverified_valid && sr.unverified_index == allowed[i].index
            && sr.unverified == allowed[i].word) begin
          want.unverified_valid = 1'b1;
          want.unverified_index = allowed[i].index;
          want.unverified       = allowed[i].word;
        end
      end
      if (!want.unverified_valid && !none_ok && allowed.size() != 0) begin
        want.unverified_valid = 1'b1;
        want.unverified_index = allowed[0].index;
        want.unverified       = allowed[0].word;
      end
    end
    if (sr !== want) begin
      string options = none_ok ? "none" : "";
      foreach (allowed[i]) begin
        options = {options, $sformatf("%s%0d:%012h", (options.len() != 0) ? ", " : "", allowed[i].index,
                                      allowed[i].word)};
      end
      tb_error($sformatf("%s: session record at 0x%08h\n  seen  %s\n  model %s\n  unverified words allowed: %s%s",
                         who, addr, describe_mem_sess(sr), describe_mem_sess(want), options,
                         ran ? {"\n  throttles: ", throttle_rule} : ""));
    end else begin
      tb_checks++;
    end

    check_repair_words(s, sr, who);
    if (ran) begin
      check_mem_run(s, sr, who);
    end
    drop_scope(s);
  endfunction

  // MBS-19, MBS-21: the REPAIR word that the row may still hold. The words
  // of the memories without a record, in order, are matched with the new
  // words that the collar saw loaded. A word is written only once the
  // central side has read its REPAIR out of the up FIFO, so the row holds
  // the last loaded word, or the next one when the abort fell between that
  // read and the write. A loss of the link changes neither.
  function void unverified_set(lhs_session s, output repair_msg_t allowed[$], output bit none_ok);
    repair_msg_t   words[$];
    int unsigned   loaded;
    int unsigned   stop;
    lhs_mem_collar collar = parts[s.part].collar;
    allowed.delete();
    none_ok = 1'b1;
    if (s.mref == null || collar == null) begin
      return;
    end

    // A session that ended before its partition saw the quiesce request sent
    // no REPAIR and loaded nothing. Its rep_base was never taken, so the scan
    // below would reach back into the repair writes of earlier sessions.
    if (!s.started) begin
      return;
    end
    for (int i = s.mem_seen; i < s.mref.result.size(); i++) begin
      foreach (s.mref.result[i].messages[k]) begin
        words.push_back(s.mref.result[i].messages[k]);
      end
    end
    stop   = (s.rep_end >= 0) ? s.rep_end : collar.rep_q.size();
    loaded = 0;
    for (int k = s.rep_base; k < stop; k++) begin
      int index = index_of_id(s, collar.rep_q[k].id);
      if (index < int'(s.mem_seen) || index < 0) begin
        continue;
      end
      if (collar.rep_q[k].data[REPAIR_W-1:0] == s.mdesc.entry[index].prior) begin
        continue;
      end
      if (loaded < words.size() && words[loaded].word == collar.rep_q[k].data[REPAIR_W-1:0]
          && words[loaded].index == MEM_IDX_W'(index)) begin
        loaded++;
      end else begin
        tb_error($sformatf("session %0d: repair write %012h to memory %0d is not the model's next word",
                           s.id, collar.rep_q[k].data[REPAIR_W-1:0], collar.rep_q[k].id));
      end
    end
    none_ok = (loaded == 0);
    if (loaded > 0) begin
      allowed.push_back(words[loaded-1]);
    end
    if (loaded < words.size()) begin
      allowed.push_back(words[loaded]);
    end
  endfunction

  // Repair words left in the partition by a session. A memory with a record
  // holds the word that its record gives. One without a record holds PRIOR,
  // or its REPAIRED word once a full verify pass has run on it and a later
  // memory has been loaded. Any other word is unverified, and only the last
  // memory loaded may hold one, which the session record must report. A
  // memory that the session never loaded is not looked at, and a power-on
  // reset within the session clears them all.
  function void check_repair_words(lhs_session s, lhs_mem_sess_record_t sr, string who);
    lhs_mem_collar collar = parts[s.part].collar;
    int unsigned   stop;
    int            held[$];
    int            last = -1;
    int unsigned   id;
    lhs_repair_t   word;
    lhs_repair_t   prior;
    bit            verified;
    bit            seen_id[int unsigned];

    last_mem_sess[s.part] = sr;
    if (s.mref == null || s.mdesc == null || collar == null || !s.started) begin
      return;
    end
    stop = (s.rep_end >= 0) ? s.rep_end : collar.rep_q.size();
    if (collar.cleared(s.rep_base, stop, s.t_push)) begin
      return;
    end
    for (int i = 0; i < int'(s.mdesc.count); i++) begin
      id = s.mdesc.entry[i].id;
      if (seen_id.exists(id)) begin
        return;
      end
      seen_id[id] = 1'b1;
      held.push_back(collar.last_load(id, s.rep_base, stop));
      if (held[i] >= 0) begin
        last = i;
      end
    end

    for (int i = 0; i < int'(s.mdesc.count); i++) begin
      if (held[i] < 0) begin
        continue;
      end
      id    = s.mdesc.entry[i].id;
      word  = collar.loads[id][held[i]].word;
      prior = s.mdesc.entry[i].prior;
      repair_words_checked++;
      if (i < int'(s.mem_seen)) begin
        tb_check(i < s.mref.result.size() && word == s.mref.result[i].record.repair,
                 $sformatf("%s: memory %0d (id %0d) holds %012h after the session, its record gives %012h",
                           who, i, id, word, (i < s.mref.result.size()) ? s.mref.result[i].record.repair : '0));
        continue;
      end
      if (word == prior) begin
        continue;
      end
      verified = i < last && i < s.mref.result.size() && s.mref.result[i].record.outcome == MEM_REPAIRED
                 && word == s.mref.result[i].record.repair
                 && collar.ops_after(id, held[i]) >= s.mref.result[i].first_pass_ops;
      if (verified) begin
        continue;
      end
      tb_check(i == last && sr.unverified_valid && sr.unverified_index == MEM_IDX_W'(i) && sr.unverified == word,
               $sformatf("%s: memory %0d (id %0d) holds unverified word %012h, loaded at collar cycle %0d, without a record; the session record reports %0d/%0d/%012h and the last memory loaded is %0d",
                         who, i, id, word, collar.loads[id][held[i]].cycle, sr.unverified_valid,
                         sr.unverified_index, sr.unverified, last));
    end
  endfunction

  function int index_of_id(lhs_session s, int unsigned id);
    for (int i = 0; i < int'(s.mdesc.count); i++) begin
      if (s.mdesc.entry[i].id == id) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Port scopes of memory sessions
  // ---------------------------------------------------------------------------

  function lhs_mem_scope scope_of(lhs_session s, bit make = 1'b0);
    lhs_mem_scope scope;
    foreach (scopes[i]) begin
      if (scopes[i].s == s) begin
        return scopes[i];
      end
    end
    if (!make) begin
      return null;
    end
    scope        = new();
    scope.s      = s;
    scope.t_open = $time;
    scopes.push_back(scope);
    return scope;
  endfunction

  function void drop_scope(lhs_session s);
    foreach (scopes[i]) begin
      if (scopes[i].s == s) begin
        scopes.delete(i);
        return;
      end
    end
  endfunction

  // THROTTLES of a memory session, for a test that knows every cut it made
  function void expect_throttles(lhs_session s, int unsigned n);
    lhs_mem_scope scope = scope_of(s, 1'b1);
    scope.throttles = int'(n);
  endfunction

  // Budget falls and commits from the session's push to the end of its
  // testing. A rate sent for a cut after that is never taken.
  function int unsigned cuts_within(lhs_mem_scope scope);
    int unsigned n = 0;
    foreach (cut_times[i]) begin
      if (cut_times[i] >= scope.t_open && (!scope.stopped || cut_times[i] < scope.t_stop)) begin
        n++;
      end
    end
    return n;
  endfunction

  // MBS-22, section 9.7: THROTTLES counts the rates taken from SET_RATE
  // that paused the engine or raised its divider. Only a cut sends such a
  // rate, and each cut sends at most one to a session, decided once
  // (TOK-25, TOK-26). A reservation throttles as a cut does but may repeat
  // (TOK-27). Raises and resumes do not count. The count is exact where the
  // test gave it, else it lies between 0 and the cuts while the session ran.
  function int unsigned want_throttles(lhs_session s, int unsigned seen, output string rule);
    lhs_mem_scope scope = scope_of(s);
    int unsigned  cuts;
    if (scope != null && scope.throttles >= 0) begin
      rule = $sformatf("exactly %0d, as the test made its cuts", scope.throttles);
      return scope.throttles;
    end
    if (s.reserve_seen) begin
      rule = "any, a reservation was possible";
      return seen;
    end
    if (scope == null) begin
      rule = "none, the session never drove mem_en_o";
      return 0;
    end
    cuts = cuts_within(scope);
    rule = $sformatf("at most %0d, the budget falls and commits while the session ran", cuts);
    return (seen <= cuts) ? seen : cuts;
  endfunction

  // Memory results that an aborted session can have queued (MBS-17,
  // MBS-20). A result needs every operation of its memory at the port, so
  // hi counts the memories whose operations all issued before mem_en_o
  // fell. The last repair write of such a memory may be the one dropped in
  // the cycle of the abort. A memory whose operations and repair writes all
  // came RESULT_SETTLE_CYCLES or more before the fall has its result
  // queued, which lo counts: its last read returns within 4 cycles (MBS-2)
  // and is compared within 13 cycles of its step (MBS-15), the analysis
  // takes at most 4 more (MBS-25) and the result is four words.
  localparam int unsigned RESULT_SETTLE_CYCLES = 32;

  function void mem_result_bounds(lhs_session s, output int unsigned lo, output int unsigned hi);
    lhs_mem_scope    scope = scope_of(s);
    lhs_mem_collar   collar = parts[s.part].collar;
    longint unsigned ops;
    int unsigned     loads;
    longint unsigned ended;
    bit              settled;
    lo = 0;
    hi = 0;
    if (scope == null || !scope.stopped || s.mref == null || collar == null) begin
      return;
    end
    ops     = 0;
    loads   = 0;
    settled = 1'b1;
    foreach (s.mref.result[i]) begin
      ops   += s.mref.result[i].ops;
      loads += s.mref.result[i].loads.size();
      if (ops > scope.ops) begin
        break;
      end
      hi++;

      // The next memory's PRIOR load ends this one, else the last event
      if (loads < scope.writes) begin
        ended = collar.rep_q[s.rep_base + loads].cycle;
      end else begin
        ended = scope.last_op;
        if (scope.writes != 0 && collar.rep_q[s.rep_base + scope.writes - 1].cycle > ended) begin
          ended = collar.rep_q[s.rep_base + scope.writes - 1].cycle;
        end
      end
      settled &= loads <= scope.writes && ended + RESULT_SETTLE_CYCLES <= scope.stop_cycle;
      if (settled) begin
        lo++;
      end
    end
  endfunction

  // Memory records of a session that ended without DONE, which are the
  // results its ABORTED counted. After an engine reset some may be lost.
  function void check_mem_count(lhs_session s, status_e status, string who);
    int unsigned lo;
    int unsigned hi;
    mem_result_bounds(s, lo, hi);
    if (status != STATUS_SOFTWARE_ABORT) begin
      lo = 0;
    end
    tb_check(s.mem_seen >= lo && s.mem_seen <= hi,
             $sformatf("%s: MBS-20 %0d memory records before the session record with status %0d, %0d to %0d expected from the port",
                       who, s.mem_seen, status, lo, hi));
  endfunction

  // A memory session that ran to its end: operations and repair writes at
  // the collar, cycles, throttles, sequencer and descriptor reads
  function void check_mem_run(lhs_session s, lhs_mem_sess_record_t sr, string who);
    lhs_mem_collar collar = parts[s.part].collar;
    lhs_mbist_ref  m      = s.mref;
    int unsigned   k;
    longint unsigned ops;

    tb_check(s.started && s.ended,
             $sformatf("%s: partition never saw the session's quiesce request rise and fall", who));

    // Every operation of the model at the port, and nothing else
    ops = m.total_ops();
    tb_check(s.mem_ops_seen == ops,
             $sformatf("%s: %0d operations at the memory port, model %0d", who, s.mem_ops_seen, ops));

    // Repair writes in order: PRIOR, then each load of section 11.6
    if (collar != null) begin
      k = s.rep_base;
      foreach (m.result[i]) begin
        foreach (m.result[i].loads[j]) begin
          if (k >= s.rep_end || collar.rep_q[k].id != m.result[i].id
              || collar.rep_q[k].data[REPAIR_W-1:0] != m.result[i].loads[j]) begin
            tb_error($sformatf("%s: repair write %0d of memory %0d (id %0d) is %s, model %012h", who, j, i,
                               m.result[i].id,
                               (k < s.rep_end) ? $sformatf("%012h to id %0d", collar.rep_q[k].data[REPAIR_W-1:0],
                                                           collar.rep_q[k].id) : "missing",
                               m.result[i].loads[j]));
            return;
          end
          k++;
        end
      end
      tb_check(k == s.rep_end, $sformatf("%s: %0d repair writes at the port, model %0d", who,
                                         s.rep_end - int'(s.rep_base), k - s.rep_base));
    end

    // MBS-22: cycles are the cycles of mem_en_o, and every operation takes one
    tb_check(sr.cycles + 2 >= s.mem_en_cycles && sr.cycles <= s.mem_en_cycles + 2 && sr.cycles >= ops,
             $sformatf("%s: MBS-22 cycles %0d, mem_en_o high for %0d cycles, %0d operations", who, sr.cycles,
                       s.mem_en_cycles, ops));
    check_mem_sequencer(s, who);
    if (!s.reused) begin
      check_mem_reads(s, who, 1'b1);
    end
  endfunction

  // PAR-3, PAR-5, MBS-4: sequencer timing of a memory session
  function void check_mem_sequencer(lhs_session s, string who);
    lhs_part_model pm = parts[s.part];
    lhs_seq_times  t;
    if (pm.seq_log.size() <= s.base_seq) begin
      tb_error($sformatf("%s: the quiesce request never fell before the record", who));
      return;
    end
    t = pm.seq_log[s.base_seq];
    tb_check(t.clamp_rise == t.ack_seen + 3,
             $sformatf("%s: PAR-3 clamp rose %0d edges after the acknowledge, expected 3", who,
                       longint'(t.clamp_rise) - longint'(t.ack_seen)));
    tb_check(t.first_mem >= t.clamp_rise + 4,
             $sformatf("%s: MBS-4 mem_en_o %0d edges after the clamp, at least 4 expected", who,
                       longint'(t.first_mem) - longint'(t.clamp_rise)));
    tb_check(t.first_scan == 0, $sformatf("%s: scan enable in a memory session", who));
    tb_check(t.reset_fall - t.reset_rise == 16,
             $sformatf("%s: PAR-5 reset pulse of %0d cycles, expected 16", who,
                       longint'(t.reset_fall) - longint'(t.reset_rise)));
    tb_check(t.clamp_fall - t.reset_fall == 4 && t.req_fall - t.clamp_fall == 4,
             $sformatf("%s: PAR-5 clamp fell %0d and quiesce request %0d cycles after, expected 4 and 4", who,
                       longint'(t.clamp_fall) - longint'(t.reset_fall),
                       longint'(t.req_fall) - longint'(t.clamp_fall)));
  endfunction

  // MBS-5: every word of the descriptor read once, exactly once when all of
  // it was needed
  function void check_mem_reads(lhs_session s, string who, bit exact);
    int unsigned bad = 0;
    foreach (s.mdesc_words[w]) begin
      int unsigned n = axi.times_read(s.desc_addr + 32'(w * 8));
      bad += exact ? (n != 1) : (n > 1);
    end
    tb_check(bad == 0, $sformatf("%s: %0d of %0d descriptor words not read %s", who, bad, s.mdesc_words.size(),
                                 exact ? "exactly once" : "at most once"));
  endfunction

  function void final_check();
    for (int p = 0; p < NUM_PART; p++) begin
      for (int i = 0; i < pending[p].size(); i++) begin
        if (pending[p][i].exp_record) begin
          tb_error($sformatf("no record for session %0d (%s)", pending[p][i].id,
                             pending[p][i].describe()));
        end
      end
    end
  endfunction

endclass

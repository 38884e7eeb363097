// =============================================================================
// tb_lhs_eng_rep.svh
// Repair port reset and unverified-repair flag tests
// =============================================================================

  // ===========================================================================
  // Repair register inputs between edges
  // ===========================================================================

  // The inputs of the repair registers and of the flag may move only at a
  // rising edge. The design's own assertion covers the second half of each
  // cycle, and this monitor the whole of it.
  realtime rise_time;

  always @(posedge clk) rise_time = $realtime;

  always @(u_dut.u_mem_port.rep_in) begin
    if (por_n && $realtime != rise_time) begin
      fail($sformatf("repair register inputs moved %0.3f ns after a rising edge",
                     $realtime - rise_time));
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Memory 0 first, with a repair word of its own as PRIOR, so that its first
  // repair write carries a known non-zero word
  function automatic mem_desc_tb_t prior_mem_desc();
    mem_desc_tb_t d;
    d = random_mem_desc(2, -1);
    d.entry[0].spare_rows            = MEM_SPARES_MAX;
    d.entry[0].spare_ios             = MEM_SPARES_MAX;
    d.entry[0].prior                 = '0;
    d.entry[0].prior.row[1].valid    = 1'b1;
    d.entry[0].prior.row[1].row      = MEM_ADDR_W'((1 << (d.entry[0].addr_bits
                                                          - d.entry[0].col_mux)) - 1);
    d.entry[0].prior.io[0].valid     = 1'b1;
    d.entry[0].prior.io[0].bit_index = MEM_BIT_W'(d.entry[0].width - 1);
    return d;
  endfunction

  // Reported after the last abort or reset: the first held report and every
  // report after it carry the flag
  function automatic void check_flag_reports(input bit want, input string what);
    int first;
    first = -1;
    foreach (iso_hist[i]) begin
      if (first < 0 && iso_hist[i].held) first = i;
    end
    check(first >= 0, $sformatf("held state reported after %s", what));
    for (int i = (first < 0) ? iso_hist.size() : first; i < iso_hist.size(); i++) begin
      check(iso_hist[i].unverified == want,
            $sformatf("ISO_STATUS %0d after %s has unverified %0d, expected %0d", i, what,
                      iso_hist[i].unverified, want));
    end
  endfunction

  task automatic wait_iso_reports(input int unsigned n, input int unsigned bound);
    int unsigned k;
    k = 0;
    while (iso_hist.size() < n && k < bound) begin
      @(posedge cclk);
      k++;
    end
  endtask

  task automatic release_held();
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    eng_cycles(20);
  endtask

  // ===========================================================================
  // Engine reset around a repair write edge
  // ===========================================================================

  // The unit's repair request rises at edge E. The port takes it through one
  // register stage, so the partition sees it from E + 2. The engine reset is
  // asserted at offsets from just after E to past E + 2, in both halves of
  // each cycle. Every outcome must be the whole PRIOR word or no write, and
  // the strobe must fall.
  task automatic test_rep_reset();
    mem_desc_tb_t    d;
    realtime         period;
    realtime         offset;
    int unsigned     k;
    int unsigned     whole;
    int unsigned     absent;
    int unsigned     steps;
    lhs_repair_t     prior;
    logic [3:0]      id;

    period = 2 * eng_half;
    steps  = 14;
    whole  = 0;
    absent = 0;
    for (int unsigned step = 0; step < steps; step++) begin
      d     = prior_mem_desc();
      prior = d.entry[0].prior;
      id    = 4'(d.entry[0].id);
      tag   = 4'(step % 16);
      send_mem_config(d);

      // START and grant as start_mem_session gives them, without waiting
      // for RATE_DONE, which can follow the first repair request
      clear_model();
      reset_checker(1'b0, DIV_MAX);
      mem_expected     = 1'b1;
      mem_cred_hold    = 1'b0;
      mem_credits_sent = 1;
      seq_next         = 0;
      epoch            = '0;
      send(DN_START, tag, 64'(KIND_MEMORY) << 7);
      wait_iso(ISO_READY, 400);
      void'(send_rate(DIV_MAX, 1'b0, 1'b1, epoch));

      // Rising edge of the unit's first repair request
      k = 0;
      while (!u_dut.bist_rep_we && k < 4000) begin
        @(posedge clk);
        #0.01;
        k++;
      end
      check(u_dut.bist_rep_we, "repair request of the first memory");
      offset = period * (0.07 + 2.9 * real'(step) / real'(steps));
      #(offset - 0.01);
      eng_rst_n <= 1'b0;

      eng_cycles(4);
      #0.05;
      check(!rep_we && rep_id == '0 && rep_data == '0,
            "repair strobe low from the fourth edge after the reset");
      eng_cycles(36);
      check(!rep_we, "no repair write during the engine reset");
      check(rep_writes.size() <= 1, $sformatf("%0d repair writes for one request",
                                              rep_writes.size()));
      if (rep_writes.size() == 0) begin
        absent++;
      end else begin
        whole++;
        check(rep_writes[0].id == id && rep_writes[0].word == prior,
              $sformatf("torn repair write %h to memory %0d, expected %h to %0d",
                        rep_writes[0].word, rep_writes[0].id, prior, id));
        check(collar[id].repair == prior, "collar holds the whole word");
      end
      $display("reset %0.3f ns after the request edge: %s", offset,
               (rep_writes.size() == 0) ? "no write" : "whole write");

      // The held report after the reset, never with the flag
      clear_model();
      eng_rst_n <= 1'b1;
      wait_link(400);
      wait_iso_reports(1, 400);
      check(iso_hist.size() != 0 && iso_hist[0].held && iso_hist[0].engine_reset
            && !iso_hist[0].unverified, "held report after the engine reset, flag clear");
      release_held();
    end
    check(whole != 0 && absent != 0, $sformatf("%0d whole and %0d absent writes", whole, absent));
  endtask

  // ===========================================================================
  // Unverified-repair flag
  // ===========================================================================

  // Memory 0 has a stuck cell and a spare row, so it gets a new repair word
  // and a verify pass. +phase gives the point of the abort: before the new
  // word is written, in the verify pass, or once memory 1 has started.
  // +cause gives the abort: software ABORT, a central reset, or the engine's
  // own reset, which never sets the flag. +clear=por ends with a power-on
  // reset instead of the next memory START.
  task automatic test_unverified();
    mem_desc_tb_t d;
    string        phase;
    string        cause;
    string        clear_by;
    bit           want;
    int unsigned  k;
    int unsigned  reports;
    lhs_repair_t  prior;
    logic [3:0]   id;

    if (!$value$plusargs("phase=%s", phase)) phase = "verify";
    if (!$value$plusargs("cause=%s", cause)) cause = "abort";
    if (!$value$plusargs("clear=%s", clear_by)) clear_by = "start";
    want = (phase == "verify") && (cause != "engine");

    d     = random_mem_desc(2, 0);
    prior = d.entry[0].prior;
    id    = 4'(d.entry[0].id);
    tag   = 4'd5;
    send_mem_config(d);
    start_mem_session(1'b0);

    k = 0;
    unique case (phase)
      "before": begin
        // Half the first pass of memory 0
        wait_ops(memory_ops(d, 0) / 2, 400000);
        check(rep_writes.size() == 1, "only PRIOR written before the abort");
      end
      "verify": begin
        while (k < 400000 && !(rep_writes.size() >= 2 && rep_writes[rep_writes.size() - 1].id == id
               && rep_writes[rep_writes.size() - 1].word != prior)) begin
          @(posedge clk);
          k++;
        end
        check(rep_writes.size() >= 2, "new repair word of memory 0 written");
        eng_cycles($urandom_range(1, 20));
        check(rep_writes[rep_writes.size() - 1].id == id, "memory 0 still in its verify pass");
      end
      default: begin
        while (k < 400000 && !(rep_writes.size() != 0
               && rep_writes[rep_writes.size() - 1].id == 4'(d.entry[1].id))) begin
          @(posedge clk);
          k++;
        end
        check(rep_writes.size() >= 3, "memory 0 repaired and memory 1 started");
        eng_cycles($urandom_range(1, 20));
      end
    endcase
    check(done_count == 0, "session still live at the abort");

    // Abort
    iso_hist.delete();
    unique case (cause)
      "link": begin
        central_rst_n <= 1'b0;
        down_q.delete();
        eng_cycles(40);
        central_rst_n <= 1'b1;
        k = 0;
        while (!(clamp && part_reset) && k < 4000) begin
          eng_cycles(1);
          k++;
        end
        wait_link(4000);
        wait_iso_reports(1, 400);
      end
      "engine": begin
        eng_rst_n <= 1'b0;
        eng_cycles(40);
        eng_rst_n <= 1'b1;
        wait_link(400);
        wait_iso_reports(1, 400);
        check(iso_hist.size() != 0 && iso_hist[0].engine_reset, "engine reset reported");
      end
      default: begin
        send(DN_ABORT, tag, '0);
        wait_end(4000);
        check(aborted_count == 1 && aborted_payload[0][3:0] == 4'(STATUS_SOFTWARE_ABORT),
              "ABORTED with SOFTWARE_ABORT");
        eng_cycles(100);
      end
    endcase
    check(clamp && part_reset && quiesce_req, "partition held after the abort");
    check_flag_reports(want, {cause, " in phase ", phase});

    // RELEASE keeps the flag
    reports = iso_hist.size();
    release_held();
    for (int unsigned i = reports; i < iso_hist.size(); i++) begin
      check(iso_hist[i].unverified == want, $sformatf("ISO_STATUS %0d after RELEASE keeps the flag",
                                                      i));
    end

    if (clear_by == "por") begin
      // A power-on reset clears it, and the change is reported
      iso_hist.delete();
      por_n <= 1'b0;
      eng_cycles(20);
      por_n <= 1'b1;
      eng_cycles(200);
      if (want) begin
        check(iso_hist.size() != 0, "ISO_STATUS after the power-on reset");
      end
      if (iso_hist.size() != 0) begin
        check(!iso_hist[iso_hist.size() - 1].unverified, "flag clear after the power-on reset");
      end
      check(!u_dut.u_mem_port.unverified_o, "flag register clear after the power-on reset");
    end

    // The next memory START clears it, so every report of that session has
    // it clear
    d   = random_mem_desc(1, -1);
    tag = 4'd6;
    send_mem_config(d);
    start_mem_session(1'b0);
    wait_end(400000);
    wait_mem_words(4 * d.count, 20000);
    check(done_count == 1, "next memory session done");
    foreach (iso_hist[i]) begin
      check(!iso_hist[i].unverified, $sformatf("ISO_STATUS %0d of the next session has the flag",
                                               i));
    end
  endtask

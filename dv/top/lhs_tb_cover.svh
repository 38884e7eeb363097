// =============================================================================
// lhs_tb_cover.svh
// Cover points on records, pauses, cuts and AXI errors
// =============================================================================

// Included in the body of module tb. Pause, cut and ring points look inside
// the design, because the ports do not show where a pause lands.

// =============================================================================
// Records
// =============================================================================

covergroup cg_cover_record with function sample(status_e        status,
                                                bit             ran,
                                                capture_order_e order,
                                                logic [2:0]     dead_before,
                                                logic [2:0]     dead_after);
  cp_record_status: coverpoint status {
    bins pass        = {STATUS_PASS};
    bins fail        = {STATUS_FAIL};
    bins bad_desc    = {STATUS_BAD_DESCRIPTOR};
    bins axi_error   = {STATUS_AXI_ERROR};
    bins timeout     = {STATUS_QUIESCE_TIMEOUT};
    bins sw_abort    = {STATUS_SOFTWARE_ABORT};
    bins eng_reset   = {STATUS_ENGINE_RESET};
    bins invalid     = {STATUS_INVALID_STATE};
  }
  cp_capture_order: coverpoint order iff (ran) {
    bins full      = {CAPTURE_FULL};
    bins half      = {CAPTURE_HALF};
    bins full_half = {CAPTURE_FULL_HALF};
    bins half_full = {CAPTURE_HALF_FULL};
  }
  cp_dead_before: coverpoint dead_before iff (ran) {
    bins dead[] = {[0:7]};
  }
  cp_dead_after: coverpoint dead_after iff (ran) {
    bins dead[] = {[0:7]};
  }
endgroup

cg_cover_record cov_record = new();

initial begin
  int unsigned seen;
  seen = 0;
  forever begin
    @(posedge clk);
    if (env != null) begin
      while (seen < env.sb.done.size()) begin
        lhs_session s;
        s = env.sb.done[seen];
        if (!s.is_memory()) begin
          cov_record.sample(s.seen_status,
                            s.seen_status inside {STATUS_PASS, STATUS_FAIL},
                            s.order, s.dead_before, s.dead_after);
        end
        seen++;
      end
    end
  end
end

// =============================================================================
// Pauses in the engines
// =============================================================================

// Where the engine stood when its rate in force turned to pause
typedef enum int {
  PAUSE_LOAD,
  PAUSE_LOAD_UNLOAD,
  PAUSE_UNLOAD,
  PAUSE_CAPTURE,
  PAUSE_BOUNDARY,
  PAUSE_FLUSH
} cover_pause_e;

// Capture window held by a pause, lhs_occ's OCC_HOLD
localparam logic [1:0] COVER_OCC_HOLD = 2'd3;

covergroup cg_cover_pause with function sample(cover_pause_e point);
  cp_pause_point: coverpoint point {
    bins load        = {PAUSE_LOAD};
    bins load_unload = {PAUSE_LOAD_UNLOAD};
    bins unload      = {PAUSE_UNLOAD};
    bins capture     = {PAUSE_CAPTURE};
    bins boundary    = {PAUSE_BOUNDARY};
  }
endgroup

cg_cover_pause cov_pause = new();

for (genvar p = 0; p < NUM_PART; p++) begin : g_cover_pause
  logic paused_q;

  always @(posedge part_clk[p]) begin
    logic         paused;
    cover_pause_e point;

    paused = u_dut.g_eng[p].u_eng.u_occ.rate_q.pause;
    if (paused && (paused_q === 1'b0) && u_sys_if.part_rst_n[p]) begin
      if (u_dut.g_eng[p].u_eng.u_occ.mode_q == COVER_OCC_HOLD) begin
        point = PAUSE_CAPTURE;
      end else if (!(u_dut.g_eng[p].u_eng.u_ctrl.op_valid_q &&
                     !u_dut.g_eng[p].u_eng.u_ctrl.op_capture_q)) begin
        point = PAUSE_BOUNDARY;
      end else if (u_dut.g_eng[p].u_eng.u_ctrl.blk_flush_q) begin
        point = PAUSE_FLUSH;
      end else if (!u_dut.g_eng[p].u_eng.u_ctrl.blk_unload_q) begin
        point = PAUSE_LOAD;
      end else if (u_dut.g_eng[p].u_eng.u_ctrl.blk_load_q) begin
        point = PAUSE_LOAD_UNLOAD;
      end else begin
        point = PAUSE_UNLOAD;
      end
      cov_pause.sample(point);
    end
    paused_q <= paused;
  end
end

// =============================================================================
// Rates taken in LOS launch periods
// =============================================================================

// Seen at the ports as a launch period longer than its divider allows: a
// short restart is a rate change, a long one a pause (lhs_part_model)
typedef enum int {
  LAUNCH_RATE_RESTART,
  LAUNCH_PAUSE_RESTART
} cover_launch_e;

covergroup cg_cover_launch with function sample(cover_launch_e what);
  cp_launch_period_rate: coverpoint what {
    bins rate  = {LAUNCH_RATE_RESTART};
    bins pause = {LAUNCH_PAUSE_RESTART};
  }
endgroup

cg_cover_launch cov_launch = new();

initial begin
  int unsigned restarts[NUM_PART];
  int unsigned pauses[NUM_PART];
  forever begin
    @(posedge clk);
    if (env != null) begin
      for (int p = 0; p < NUM_PART; p++) begin
        while (restarts[p] < env.parts[p].launch_restarts) begin
          cov_launch.sample(LAUNCH_RATE_RESTART);
          restarts[p]++;
        end
        while (pauses[p] < env.parts[p].launch_pauses) begin
          cov_launch.sample(LAUNCH_PAUSE_RESTART);
          pauses[p]++;
        end
      end
    end
  end
end

// =============================================================================
// Pauses and throttles in memory address steps
// =============================================================================

covergroup cg_cover_mem_rate with function sample(lhs_mem_step_e phase, bit pause);
  cp_mem_pause_phase: coverpoint phase iff (pause) {
    bins issue      = {MEM_STEP_ISSUE};
    bins reads      = {MEM_STEP_READS};
    bins compare    = {MEM_STEP_COMPARE};
    bins idle       = {MEM_STEP_IDLE};
    bins boundary   = {MEM_STEP_BOUNDARY};
    bins element    = {MEM_STEP_ELEMENT};
    bins background = {MEM_STEP_BACKGROUND};
    bins between    = {MEM_STEP_BETWEEN};
  }
  cp_mem_throttle_phase: coverpoint phase iff (!pause) {
    bins issue      = {MEM_STEP_ISSUE};
    bins reads      = {MEM_STEP_READS};
    bins compare    = {MEM_STEP_COMPARE};
    bins idle       = {MEM_STEP_IDLE};
    bins boundary   = {MEM_STEP_BOUNDARY};
    bins element    = {MEM_STEP_ELEMENT};
    bins background = {MEM_STEP_BACKGROUND};
    bins between    = {MEM_STEP_BETWEEN};
  }
endgroup

cg_cover_mem_rate cov_mem_rate = new();

// The rate request, rate point, operations and debug phase are those of the
// memory BIST unit, whose operations reach the port in the same cycle.
for (genvar p = 0; p < NUM_PART; p++) begin : g_cover_mem_rate
  lhs_mem_step_monitor monitor = new();

  always @(posedge part_clk[p]) begin
    lhs_mem_step_e where;
    bit            pause;
    lhs_session    running;
    logic [47:0]   dbg;

    running = null;
    if (env != null && env.sb.pending[p].size() != 0) begin
      running = env.sb.pending[p][0];
    end
    dbg = u_dut.g_eng[p].u_eng.u_mbist.dbg_o;

    // done_o stays high until the next load, so the load is looked at first
    if (u_sys_if.part_rst_n[p] !== 1'b1 || running == null || !running.is_memory()) begin
      monitor.stop();
    end else if (u_dut.g_eng[p].u_eng.u_mbist.load_i) begin
      monitor.start(running.mdesc);
    end else if (u_dut.g_eng[p].u_eng.u_mbist.done_o || u_dut.g_eng[p].u_eng.u_mbist.stop_i) begin
      monitor.stop();
    end

    if (monitor.sample(u_dut.g_eng[p].u_eng.u_mbist.rate_wait_i, u_dut.g_eng[p].u_eng.u_mbist.rate_i,
                       u_dut.g_eng[p].u_eng.u_mbist.rate_o, u_dut.g_eng[p].u_eng.u_mbist.apply_o,
                       u_dut.g_eng[p].u_eng.u_mbist.mem_we_o || u_dut.g_eng[p].u_eng.u_mbist.mem_re_o,
                       u_dut.g_eng[p].u_eng.u_mbist.mem_re_o, dbg[42:40], dbg[3:0], where, pause)) begin
      cov_mem_rate.sample(where, pause);
      lhs_mem_step_hits::count[pause][where]++;
    end
  end
end

// =============================================================================
// Budget cuts, record ring and AXI errors
// =============================================================================

typedef enum int {
  CUT_THROTTLE,
  CUT_PAUSE,
  CUT_PAUSE_OLDEST
} cover_cut_e;

typedef enum int {
  AXI_READ_SLVERR,
  AXI_READ_DECERR,
  AXI_WRITE_SLVERR,
  AXI_WRITE_DECERR
} cover_axi_e;

covergroup cg_cover_cut with function sample(cover_cut_e action);
  cp_cut_action: coverpoint action {
    bins throttle     = {CUT_THROTTLE};
    bins pause        = {CUT_PAUSE};
    bins pause_oldest = {CUT_PAUSE_OLDEST};
  }
endgroup

covergroup cg_cover_ring with function sample(bit full);
  cp_ring_full: coverpoint full {
    bins full = {1'b1};
  }
endgroup

covergroup cg_cover_axi with function sample(cover_axi_e kind);
  cp_axi_error: coverpoint kind {
    bins read_slverr  = {AXI_READ_SLVERR};
    bins read_decerr  = {AXI_READ_DECERR};
    bins write_slverr = {AXI_WRITE_SLVERR};
    bins write_decerr = {AXI_WRITE_DECERR};
  }
endgroup

cg_cover_cut  cov_cut  = new();
cg_cover_ring cov_ring = new();
cg_cover_axi  cov_axi  = new();

always @(posedge clk) begin
  if (u_sys_if.rst_n === 1'b1) begin
    // Cuts, counted per session sent a throttle or a pause
    if (u_dut.u_core.u_pwr.cut) begin
      for (int s = 0; s < NUM_PART; s++) begin
        if (u_dut.u_core.u_pwr.u_sess.send_throttle[s]) begin
          cov_cut.sample(CUT_THROTTLE);
        end
        if (u_dut.u_core.u_pwr.u_sess.send_pause[s]) begin
          logic [NUM_PART-1:0] older;
          for (int j = 0; j < NUM_PART; j++) begin
            older[j] = u_dut.u_core.u_pwr.u_sess.older_q[j][s] && u_dut.u_core.u_pwr.u_sess.live_q[j];
          end
          cov_cut.sample((older == '0) ? CUT_PAUSE_OLDEST : CUT_PAUSE);
        end
      end
    end

    // A finished record held back by a full ring
    if (u_dut.u_core.u_log.rec_valid_i && !u_dut.u_core.u_log.ring_room) begin
      cov_ring.sample(1'b1);
    end

    // Error responses as the design accepts them
    if (u_axi_if.rvalid && u_axi_if.rready && u_axi_if.rresp[1]) begin
      cov_axi.sample(u_axi_if.rresp[0] ? AXI_READ_DECERR : AXI_READ_SLVERR);
    end
    if (u_axi_if.bvalid && u_axi_if.bready && u_axi_if.bresp[1]) begin
      cov_axi.sample(u_axi_if.bresp[0] ? AXI_WRITE_DECERR : AXI_WRITE_SLVERR);
    end
  end
end

// =============================================================================
// Report
// =============================================================================

// Share of the bins hit, per cover point, for +COVER_REPORT. Verilator takes
// no member of a covergroup and writes its points to its coverage file, so
// the report is left out there.
`ifndef VERILATOR
final begin
  if ($test$plusargs("COVER_REPORT") && env != null) begin
    $display("cover: cp_record_status %0.1f", cov_record.cp_record_status.get_coverage());
    $display("cover: cp_capture_order %0.1f", cov_record.cp_capture_order.get_coverage());
    $display("cover: cp_dead_before %0.1f", cov_record.cp_dead_before.get_coverage());
    $display("cover: cp_dead_after %0.1f", cov_record.cp_dead_after.get_coverage());
    $display("cover: cp_pause_point %0.1f", cov_pause.cp_pause_point.get_coverage());
    $display("cover: cp_cut_action %0.1f", cov_cut.cp_cut_action.get_coverage());
    $display("cover: cp_ring_full %0.1f", cov_ring.cp_ring_full.get_coverage());
    $display("cover: cp_axi_error %0.1f", cov_axi.cp_axi_error.get_coverage());
    $display("cover: cg_record.cp_status %0.1f", env.sb.cg_record.cp_status.get_coverage());
    $display("cover: cg_record.cp_len %0.1f", env.sb.cg_record.cp_len.get_coverage());
    $display("cover: cg_record.cp_order %0.1f", env.sb.cg_record.cp_order.get_coverage());
    $display("cover: cg_record.cp_mode %0.1f", env.sb.cg_record.cp_mode.get_coverage());
    $display("cover: cg_record.cp_mask %0.1f", env.sb.cg_record.cp_mask.get_coverage());
    $display("cover: cg_record.cp_reseed %0.1f", env.sb.cg_record.cp_reseed.get_coverage());
    $display("cover: cg_record.cp_flush %0.1f", env.sb.cg_record.cp_flush.get_coverage());
    $display("cover: cg_record.cp_div %0.1f", env.sb.cg_record.cp_div.get_coverage());
    $display("cover: cg_record.cp_stalls %0.1f", env.sb.cg_record.cp_stalls.get_coverage());
    $display("cover: cg_record.cp_throttles %0.1f", env.sb.cg_record.cp_throttles.get_coverage());
    $display("cover: cg_record.x_order_mode %0.1f", env.sb.cg_record.x_order_mode.get_coverage());
    $display("cover: cg_record.x_mask_reseed %0.1f", env.sb.cg_record.x_mask_reseed.get_coverage());
    $display("cover: cp_launch_period_rate %0.1f", cov_launch.cp_launch_period_rate.get_coverage());
    $display("cover: cg_launch.cp_launch_order %0.1f", env.sb.cg_launch.cp_launch_order.get_coverage());
    $display("cover: cg_launch.x_launch_mode %0.1f", env.sb.cg_launch.x_launch_mode.get_coverage());
    $display("cover: cg_launch.x_launch_mask_reseed %0.1f", env.sb.cg_launch.x_launch_mask_reseed.get_coverage());
    $display("cover: cg_launch.x_launch_stalls %0.1f", env.sb.cg_launch.x_launch_stalls.get_coverage());
    $display("cover: cg_launch.x_launch_throttles %0.1f", env.sb.cg_launch.x_launch_throttles.get_coverage());
    $display("cover: cg_los_refused.cp_los_refused %0.1f", env.sb.cg_los_refused.cp_los_refused.get_coverage());
    $display("cover: cp_mem_pause_phase %0.1f", cov_mem_rate.cp_mem_pause_phase.get_coverage());
    $display("cover: cp_mem_throttle_phase %0.1f", cov_mem_rate.cp_mem_throttle_phase.get_coverage());
    $display("cover: cg_mem_record.cp_mem_outcome %0.1f", env.sb.cg_mem_record.cp_mem_outcome.get_coverage());
    $display("cover: cg_mem_record.cp_mem_reruns %0.1f", env.sb.cg_mem_record.cp_mem_reruns.get_coverage());
    $display("cover: cg_mem_record.cp_mem_bad_spares %0.1f", env.sb.cg_mem_record.cp_mem_bad_spares.get_coverage());
    $display("cover: cg_mem_record.cp_mem_fail_count %0.1f", env.sb.cg_mem_record.cp_mem_fail_count.get_coverage());
    $display("cover: cg_mem_record.cp_mem_fail_background %0.1f",
             env.sb.cg_mem_record.cp_mem_fail_background.get_coverage());
    $display("cover: cg_mem_session.cp_mem_status %0.1f", env.sb.cg_mem_session.cp_mem_status.get_coverage());
    $display("cover: cg_mem_session.cp_mem_tested %0.1f", env.sb.cg_mem_session.cp_mem_tested.get_coverage());
    $display("cover: cg_mem_session.cp_mem_unverified %0.1f", env.sb.cg_mem_session.cp_mem_unverified.get_coverage());
    $display("cover: cg_mem_session.cp_mem_throttles %0.1f", env.sb.cg_mem_session.cp_mem_throttles.get_coverage());
    $display("cover: cg_mem_fault.cp_mem_fault_class %0.1f",
             env.sb.cg_mem_fault.cp_mem_fault_class.get_coverage());
    $display("cover: cg_mem_algorithm.cp_mem_background %0.1f",
             env.sb.cg_mem_algorithm.cp_mem_background.get_coverage());
    $display("cover: cg_mem_algorithm.cp_mem_order %0.1f", env.sb.cg_mem_algorithm.cp_mem_order.get_coverage());
  end
end
`endif

// =============================================================================
// tb_lhs_occ.sv
// Clock controller enables against a timing model
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_occ;
  import lhs_pkg::*;

  localparam int unsigned WIN_STEPS  = 32;
  localparam int unsigned MAX_ERRORS = 40;

  // ===========================================================================
  // Clock, reset and the unit under test
  // ===========================================================================

  logic    clk;
  logic    rst_n;
  realtime half_period = 1.0;

  `LHS_TB_CLOCK(clk, half_period)

  logic           [2:0] dead_before;
  logic           [2:0] dead_after;
  capture_order_e       order;
  launch_e              launch;
  logic                 enable;
  rate_t                rate_req;
  rate_t                rate_in_force;
  logic                 apply;
  logic                 op_valid;
  logic                 op_capture;
  logic                 op_launch;
  logic                 take;
  logic                 period_end;
  logic                 busy;
  logic                 scan_en;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                 capture_full;
  logic                 capture_half;

  lhs_occ u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .dead_before_i (dead_before),
    .dead_after_i  (dead_after),
    .order_i       (order),
    .launch_i      (launch),
    .enable_i      (enable),
    .rate_i        (rate_req),
    .rate_o        (rate_in_force),
    .apply_o       (apply),
    .op_valid_i    (op_valid),
    .op_capture_i  (op_capture),
    .op_launch_i   (op_launch),
    .take_o        (take),
    .period_end_o  (period_end),
    .busy_o        (busy),
    .scan_en_o     (scan_en),
    .shift_en_o    (shift_en),
    .capture_full_o(capture_full),
    .capture_half_o(capture_half)
  );

  tb_lhs_occ_props u_props (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .order_i       (order),
    .launch_i      (launch),
    .enable_i      (enable),
    .op_valid_i    (op_valid),
    .op_capture_i  (op_capture),
    .op_launch_i   (op_launch),
    .take_o        (take),
    .rate_o        (rate_in_force),
    .apply_o       (apply),
    .busy_o        (busy),
    .scan_en_o     (scan_en),
    .shift_en_o    (shift_en),
    .capture_full_o(capture_full),
    .capture_half_o(capture_half)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef enum int {
    M_IDLE,
    M_SHIFT,
    M_LAUNCH,
    M_LAUNCH_HOLD,
    M_WINDOW,
    M_WINDOW_HOLD
  } model_state_e;

  typedef enum int {
    OP_SHIFT,
    OP_LAUNCH,
    OP_WINDOW
  } op_kind_e;

  // Window program of the session: one entry per window cycle
  int unsigned win_len;
  bit          win_full [WIN_STEPS];
  bit          win_half [WIN_STEPS];
  bit          win_rate [WIN_STEPS];

  model_state_e m_state;
  int unsigned  m_pos;
  int unsigned  m_div;
  int unsigned  m_step;
  bit           m_scan;
  rate_t        m_rate;
  bit           m_rate_known;
  bit           m_los;

  // Expected outputs of the current cycle
  bit                    x_apply;
  bit                    x_take;
  bit                    x_end;
  bit                    x_busy;
  bit                    x_scan;
  bit [NUM_GROUPS-1:0]   x_shift;
  bit                    x_full;
  bit                    x_half;

  int unsigned errors = 0;
  longint unsigned checks = 0;
  longint unsigned cycle = 0;

  // Counts of what the stimulus reached, printed at the end
  longint unsigned n_launch_edges = 0;
  longint unsigned n_launch_restarts = 0;
  longint unsigned n_launch_holds = 0;
  longint unsigned n_window_holds = 0;
  longint unsigned n_loc_windows = 0;
  longint unsigned n_rate_changes = 0;

  function automatic bit [NUM_GROUPS-1:0] stagger(int unsigned div, int unsigned pos);
    bit [NUM_GROUPS-1:0] row = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      row[g] = ((g * div) / NUM_GROUPS) == pos;
    end
    return row;
  endfunction

  function automatic void add_step(bit full, bit half);
    win_full[win_len] = full;
    win_half[win_len] = half;
    win_len++;
  endfunction

  // LOC: dead cycles, the pairs of ORDER, dead cycles. A cycle is a rate
  // point when it is the last one or the next one is dead or a launch pulse.
  // LOS: the single pulses of ORDER after the launch edge, then the dead
  // cycles after. The last pulse and every later cycle are rate points.
  function automatic void build_window(bit los, capture_order_e ord, int unsigned cycles_before,
                                       int unsigned cycles_after);
    bit          holdable [WIN_STEPS];
    int unsigned last_pulse;

    win_len = 0;
    for (int unsigned s = 0; s < WIN_STEPS; s++) begin
      holdable[s] = 1'b0;
      win_rate[s] = 1'b0;
    end

    if (!los) begin
      repeat (cycles_before) begin
        holdable[win_len] = 1'b1;
        add_step(0, 0);
      end
      if (ord == CAPTURE_FULL || ord == CAPTURE_FULL_HALF) begin
        holdable[win_len] = 1'b1;
        add_step(1, 0);
        add_step(1, 0);
      end
      if (ord != CAPTURE_FULL) begin
        holdable[win_len] = 1'b1;
        add_step(0, 1);
        add_step(0, 0);
        add_step(0, 1);
      end
      if (ord == CAPTURE_HALF_FULL) begin
        holdable[win_len] = 1'b1;
        add_step(1, 0);
        add_step(1, 0);
      end
      repeat (cycles_after) begin
        holdable[win_len] = 1'b1;
        add_step(0, 0);
      end
      for (int unsigned s = 0; s < win_len; s++) begin
        win_rate[s] = (s == win_len - 1) || holdable[s+1];
      end
    end else begin
      case (ord)
        CAPTURE_FULL:      add_step(1, 0);
        CAPTURE_HALF: begin
          add_step(0, 0);
          add_step(0, 1);
        end
        default: begin
          add_step(1, 0);
          add_step(0, 1);
        end
      endcase
      last_pulse = win_len - 1;
      repeat (cycles_after) add_step(0, 0);
      for (int unsigned s = 0; s < win_len; s++) begin
        win_rate[s] = (s >= last_pulse);
      end
    end
  endfunction

  function automatic op_kind_e op_kind();
    if (op_capture) return OP_WINDOW;
    if (m_los && op_launch) return OP_LAUNCH;
    return OP_SHIFT;
  endfunction

  function automatic void model_reset();
    m_state      = M_IDLE;
    m_pos        = 0;
    m_div        = DIV_MAX;
    m_step       = 0;
    m_scan       = 1'b0;
    m_rate_known = 1'b0;
  endfunction

  // Outputs of the cycle from the model state and the inputs of the cycle
  function automatic void model_predict();
    bit last;

    x_apply = 1'b0;
    x_take  = 1'b0;
    x_end   = 1'b0;
    x_busy  = 1'b1;
    x_scan  = 1'b0;
    x_shift = '0;
    x_full  = 1'b0;
    x_half  = 1'b0;

    case (m_state)
      M_IDLE: begin
        x_busy  = 1'b0;
        x_scan  = m_scan;
        x_apply = 1'b1;
        x_take  = enable && op_valid && !rate_req.pause;
      end

      M_SHIFT: begin
        last    = (m_pos == m_div - 1);
        x_scan  = 1'b1;
        x_shift = stagger(m_div, m_pos);
        x_end   = last;
        x_apply = last;
        x_take  = last && enable && op_valid && !rate_req.pause;
      end

      M_LAUNCH: begin
        last    = (m_pos == m_div + dead_before - 1);
        x_scan  = 1'b1;
        x_shift = last ? '1 : '0;
        x_end   = last;
        x_apply = !last;
        x_take  = last && enable && op_valid && op_capture;
      end

      M_LAUNCH_HOLD: begin
        x_scan  = 1'b1;
        x_apply = 1'b1;
      end

      M_WINDOW: begin
        x_full  = win_full[m_step];
        x_half  = win_half[m_step];
        x_apply = win_rate[m_step];
      end

      M_WINDOW_HOLD: begin
        x_apply = 1'b1;
      end

      default: ;
    endcase
  endfunction

  function automatic void start_op(op_kind_e kind, int unsigned div);
    m_pos = 0;
    m_div = div;
    case (kind)
      OP_SHIFT: begin
        m_state = M_SHIFT;
        m_scan  = 1'b1;
      end
      OP_LAUNCH: begin
        m_state = M_LAUNCH;
        m_scan  = 1'b1;
      end
      default: begin
        m_state = M_WINDOW;
        m_step  = 0;
        m_scan  = 1'b0;
        n_loc_windows++;
      end
    endcase
  endfunction

  // State after the edge that ends the cycle
  function automatic void model_advance();
    rate_t previous;
    bit    last;

    previous = m_rate;
    if (x_apply) begin
      if (m_rate_known && rate_req != m_rate) begin
        n_rate_changes++;
      end
      m_rate       = rate_req;
      m_rate_known = 1'b1;
    end

    case (m_state)
      M_IDLE: begin
        if (x_take) begin
          start_op(op_kind(), rate_req.div);
        end
      end

      M_SHIFT: begin
        if (m_pos == m_div - 1) begin
          if (x_take) begin
            start_op(op_kind(), rate_req.div);
          end else begin
            m_state = M_IDLE;
          end
        end else begin
          m_pos++;
        end
      end

      M_LAUNCH: begin
        last = (m_pos == m_div + dead_before - 1);
        if (last) begin
          n_launch_edges++;
          m_state = M_WINDOW;
          m_step  = 0;
          m_scan  = 1'b0;
        end else if (rate_req != previous && rate_req.pause) begin
          n_launch_holds++;
          m_state = M_LAUNCH_HOLD;
        end else if (rate_req != previous) begin
          n_launch_restarts++;
          m_pos = 0;
          m_div = rate_req.div;
        end else begin
          m_pos++;
        end
      end

      M_LAUNCH_HOLD: begin
        if (!rate_req.pause) begin
          n_launch_restarts++;
          m_state = M_LAUNCH;
          m_pos   = 0;
          m_div   = rate_req.div;
        end
      end

      M_WINDOW: begin
        if (m_step == win_len - 1) begin
          m_state = M_IDLE;
        end else if (x_apply && rate_req.pause) begin
          n_window_holds++;
          m_state = M_WINDOW_HOLD;
          m_step++;
        end else begin
          m_step++;
        end
      end

      M_WINDOW_HOLD: begin
        if (!rate_req.pause) begin
          m_state = M_WINDOW;
        end
      end

      default: ;
    endcase

    if (!enable) begin
      m_scan = 1'b0;
    end
  endfunction

  function automatic void compare_bit(string name, logic seen, bit expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= MAX_ERRORS) begin
        $display("ERROR cycle %0d %s: expected %0b, seen %0b (%s order %0d dead_before %0d dead_after %0d div %0d state %s pos %0d step %0d rate %0b/%0d)",
                 cycle, name, expected, seen, m_los ? "LOS" : "LOC", order, dead_before,
                 dead_after, m_div, m_state.name(), m_pos, m_step, rate_req.pause,
                 rate_req.div);
      end
    end
  endfunction

  // Cycle trace for debugging, from +trace_from=N to +trace_to=N
  longint unsigned trace_from = 0;
  longint unsigned trace_to = 0;

  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  always @(posedge clk) begin
    if (cycle >= trace_from && cycle < trace_to) begin
      $display("cycle %0d t %0t rst %b en %b rate %0b/%0d op %b%b%b | apply %b take %b end %b busy %b scan %b shift %04h full %b half %b rate_o %0b/%0d | model %s pos %0d step %0d",
               cycle, $realtime, rst_n, enable, rate_req.pause, rate_req.div, op_valid,
               op_capture, op_launch, apply, take, period_end, busy, scan_en, shift_en,
               capture_full, capture_half, rate_in_force.pause, rate_in_force.div,
               m_state.name(), m_pos, m_step);
    end
  end

  // Cycle watchdog: an operation offered or a window running must make
  // progress, so a controller that never takes or never ends fails here
  localparam int unsigned STUCK_LIMIT = 4096;
  int unsigned stuck_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || take || !(op_valid || busy)) begin
      stuck_cycles = 0;
    end else if (++stuck_cycles == STUCK_LIMIT) begin
      $display("ERROR cycle watchdog: no take and no end for %0d cycles at cycle %0d",
               STUCK_LIMIT, cycle);
      $finish;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
    end else begin
      model_predict();
      compare_bit("apply_o", apply, x_apply);
      compare_bit("take_o", take, x_take);
      compare_bit("period_end_o", period_end, x_end);
      compare_bit("busy_o", busy, x_busy);
      compare_bit("scan_en_o", scan_en, x_scan);
      compare_bit("capture_full_o", capture_full, x_full);
      compare_bit("capture_half_o", capture_half, x_half);
      checks++;
      if (shift_en !== x_shift) begin
        errors++;
        if (errors <= MAX_ERRORS) begin
          $display("ERROR cycle %0d shift_en_o: expected %04h, seen %04h (%s order %0d dead_before %0d dead_after %0d div %0d state %s pos %0d)",
                   cycle, x_shift, shift_en, m_los ? "LOS" : "LOC", order, dead_before,
                   dead_after, m_div, m_state.name(), m_pos);
        end
      end
      if (m_rate_known) begin
        checks++;
        if (rate_in_force !== m_rate) begin
          errors++;
          if (errors <= MAX_ERRORS) begin
            $display("ERROR cycle %0d rate_o: expected %0b/%0d, seen %0b/%0d", cycle,
                     m_rate.pause, m_rate.div, rate_in_force.pause, rate_in_force.div);
          end
        end
      end
      model_advance();
    end
  end

  // ===========================================================================
  // Engine-side stimulus
  // ===========================================================================

  int unsigned seed;
  string       scenario;
  int unsigned rate_percent = 0;
  int unsigned pause_percent = 30;
  bit          random_rates = 1'b0;
  bit          stop_traffic = 1'b0;
  bit          traffic_done = 1'b0;
  bit          reset_at_edge = 1'b0;
  longint unsigned n_resets = 0;

  function automatic rate_t random_rate(bit allow_pause);
    rate_t r;
    r.pause = allow_pause && ($urandom_range(99) < pause_percent);
    r.div   = DIV_W'($urandom_range(DIV_MAX, DIV_MIN));
    return r;
  endfunction

  // Background rate requests of the random scenario. A paused rate is held
  // for a short while, then replaced by a running one.
  initial begin
    forever begin
      @(posedge clk);
      if (random_rates && rst_n && ($urandom_range(999) < rate_percent * 10)) begin
        if (rate_req.pause) begin
          rate_req <= random_rate(0);
        end else begin
          rate_req <= random_rate(1);
        end
      end
    end
  end

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic start_session(bit los, capture_order_e ord, int unsigned cycles_before,
                               int unsigned cycles_after, int unsigned div);
    enable <= 1'b0;
    idle(2);
    m_los       = los;
    launch      <= los ? LAUNCH_LOS : LAUNCH_LOC;
    order       <= ord;
    dead_before <= 3'(cycles_before);
    dead_after  <= 3'(cycles_after);
    rate_req    <= '{pause: 1'b0, div: DIV_W'(div)};
    build_window(los, ord, cycles_before, cycles_after);
    idle(2);
    enable <= 1'b1;
    idle(1);
  endtask

  task automatic end_session();
    op_valid   <= 1'b0;
    op_capture <= 1'b0;
    op_launch  <= 1'b0;
    do begin
      @(posedge clk);
    end while (busy);
    enable <= 1'b0;
    idle(2);
  endtask

  // One block of shift periods as the engine offers it: op_valid from a
  // register, and the next operation set up in the cycle after each take.
  // With a window the last shift is the launch period in LOS, and the capture
  // follows the last shift's take.
  event load_started;

  task automatic run_block(int unsigned periods, bit window);
    int unsigned taken = 0;

    if (stop_traffic) begin
      return;
    end
    op_valid   <= 1'b1;
    op_capture <= window && (periods == 0);
    op_launch  <= window && m_los && (periods == 1);
    forever begin
      @(posedge clk);
      if (stop_traffic) begin
        break;
      end
      if (take) begin
        taken++;
        if (taken == 1 && window) begin
          -> load_started;
        end
        if (taken == periods + (window ? 1 : 0)) begin
          op_valid   <= 1'b0;
          op_capture <= 1'b0;
          op_launch  <= 1'b0;
          break;
        end
        op_capture <= window && (taken == periods);
        op_launch  <= window && m_los && (taken + 1 == periods);
      end
    end
  endtask

  task automatic wait_quiet(int unsigned gap);
    do begin
      @(posedge clk);
    end while (busy && !stop_traffic);
    idle(gap);
  endtask

  // Flush, patterns and final unload of one session
  task automatic run_patterns(int unsigned length, int unsigned patterns, bit flush,
                              int unsigned max_gap);
    if (flush) begin
      run_block(length + 4, 0);
      wait_quiet($urandom_range(max_gap));
    end
    for (int unsigned p = 0; p < patterns; p++) begin
      run_block(length, 1);
      wait_quiet($urandom_range(max_gap));
    end
    run_block(length, 0);
    wait_quiet($urandom_range(max_gap));
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // Every divider, order, DEAD_BEFORE and DEAD_AFTER at a fixed rate
  task automatic scenario_grid(bit los);
    for (int unsigned div = DIV_MIN; div <= DIV_MAX; div++) begin
      for (int unsigned ord = 0; ord < 4; ord++) begin
        if (los && ord == CAPTURE_HALF_FULL) continue;
        for (int unsigned cycles_before = 0; cycles_before < 8; cycles_before++) begin
          for (int unsigned cycles_after = 0; cycles_after < 8; cycles_after++) begin
            start_session(los, capture_order_e'(ord), cycles_before, cycles_after, div);
            run_patterns((cycles_before + cycles_after) % 3 + 1, 2, (div + cycles_before) % 4 == 0, 2);
            end_session();
          end
        end
      end
    end
  endtask

  // One rate request at every offset from the first take of a load, through
  // its shift periods (the last one the launch period in LOS) and the window.
  // The request is a pause resumed at the same divider, a new divider, or a
  // pause resumed at a new divider.
  task automatic rate_at(int unsigned offset, int unsigned kind, int unsigned div_new,
                         int unsigned hold);
    @(load_started);
    idle(offset);
    case (kind)
      0: begin
        rate_req <= '{pause: 1'b1, div: rate_req.div};
        idle(hold);
        rate_req <= '{pause: 1'b0, div: rate_req.div};
      end
      1: rate_req <= '{pause: 1'b0, div: DIV_W'(div_new)};
      default: begin
        rate_req <= '{pause: 1'b1, div: rate_req.div};
        idle(hold);
        rate_req <= '{pause: 1'b0, div: DIV_W'(div_new)};
      end
    endcase
  endtask

  task automatic scenario_sweep(bit los);
    int unsigned div = DIV_MIN;
    int unsigned span;
    int unsigned length;

    for (int unsigned ord = 0; ord < 4; ord++) begin
      if (los && ord == CAPTURE_HALF_FULL) continue;
      for (int unsigned cycles_before = 0; cycles_before < 8; cycles_before++) begin
        for (int unsigned cycles_after = 0; cycles_after < 8; cycles_after++) begin
          build_window(los, capture_order_e'(ord), cycles_before, cycles_after);
          for (length = 1; length <= 2; length++) begin
            div = DIV_MIN + (div + 3) % (DIV_MAX - DIV_MIN + 1);
            span = length * div + cycles_before + win_len + 3;
            for (int unsigned offset = 0; offset < span; offset++) begin
              for (int unsigned kind = 0; kind < 3; kind++) begin
                start_session(los, capture_order_e'(ord), cycles_before, cycles_after, div);
                fork
                  rate_at(offset, kind, DIV_MIN + (div + 5) % (DIV_MAX - DIV_MIN + 1),
                          1 + (offset + kind) % 4);
                  begin
                    run_block(length, 1);
                    wait_quiet(0);
                    run_block(1, 0);
                    wait_quiet(0);
                  end
                join
                end_session();
              end
            end
          end
        end
      end
    end
  endtask

  // Random sessions, lengths, gaps and rate requests, with resets in between
  // and in mid-traffic. A reset stops the traffic through stop_traffic, so
  // the block loops end without offering an operation after it.
  task automatic scenario_random(int unsigned sessions, bit mixed, bit los);
    bit          session_los;
    int unsigned ord;

    random_rates = 1'b1;
    rate_percent = 4;
    for (int unsigned s = 0; s < sessions; s++) begin
      session_los = mixed ? 1'($urandom_range(1)) : los;
      ord = $urandom_range(session_los ? 2 : 3);
      start_session(session_los, capture_order_e'(ord), $urandom_range(7), $urandom_range(7),
                    $urandom_range(DIV_MAX, DIV_MIN));
      stop_traffic = 1'b0;
      fork
        begin
          run_patterns($urandom_range(6, 1), $urandom_range(4, 1), 1'($urandom_range(1)),
                       $urandom_range(4));
          traffic_done = 1'b1;
        end
        begin
          if ($urandom_range(7) == 0) begin
            idle($urandom_range(150, 5));
            if (!traffic_done) begin
              // The reset falls and rises between edges, or with +reset_at_edge
              // in the same time step as a rising edge
              stop_traffic = 1'b1;
              if (!reset_at_edge) begin
                @(negedge clk);
              end
              rst_n      <= 1'b0;
              op_valid   <= 1'b0;
              op_capture <= 1'b0;
              op_launch  <= 1'b0;
              idle($urandom_range(3, 1));
              if (!reset_at_edge) begin
                @(negedge clk);
              end
              rst_n <= 1'b1;
              n_resets++;
            end
          end
        end
      join
      traffic_done = 1'b0;
      stop_traffic = 1'b0;
      random_rates = 1'b0;
      if (rate_req.pause) begin
        rate_req <= random_rate(0);
      end
      end_session();
      random_rates = 1'b1;
    end
    random_rates = 1'b0;
  endtask

  initial begin
    `LHS_TB_SEED(seed)
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "loc_grid";
    end
    reset_at_edge = $test$plusargs("reset_at_edge");

    rst_n       = 1'b0;
    enable      = 1'b0;
    op_valid    = 1'b0;
    op_capture  = 1'b0;
    op_launch   = 1'b0;
    dead_before = '0;
    dead_after  = '0;
    order       = CAPTURE_FULL;
    launch      = LAUNCH_LOC;
    rate_req    = '{pause: 1'b0, div: DIV_W'(DIV_MAX)};
    m_los       = 1'b0;
    build_window(0, CAPTURE_FULL, 0, 0);
    idle(4);
    rst_n <= 1'b1;
    idle(3);

    case (scenario)
      "loc_grid":     scenario_grid(0);
      "los_grid":     scenario_grid(1);
      "loc_sweep":    scenario_sweep(0);
      "los_sweep":    scenario_sweep(1);
      "loc_random":   scenario_random(600, 0, 0);
      "los_random":   scenario_random(600, 0, 1);
      "mixed_random": scenario_random(800, 1, 0);
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase
    idle(4);

    $display("scenario %s seed %0d: %0d checks, %0d cycles, LOC windows %0d, launch edges %0d, launch restarts %0d, launch holds %0d, window holds %0d, rate changes %0d, resets %0d",
             scenario, seed, checks, cycle, n_loc_windows, n_launch_edges, n_launch_restarts,
             n_launch_holds, n_window_holds, n_rate_changes, n_resets);
    if (scenario.substr(0, 2) == "los" && n_launch_edges == 0) begin
      $display("ERROR no launch edge was reached");
      errors++;
    end
    if (u_props.failures != 0) begin
      $display("ERROR %0d port assertion failures", u_props.failures);
      errors += u_props.failures;
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d mismatches", errors);
    end
    $finish;
  end

endmodule

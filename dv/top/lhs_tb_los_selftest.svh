// =============================================================================
// lhs_tb_los_selftest.svh
// Launch-off-shift checks of the reference model alone
// =============================================================================

class lhs_test_los_model extends lhs_test_base;

  int unsigned late_differs;
  int unsigned loc_late_differs;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    check_hand();
    for (int i = 0; i < 48; i++) begin
      lhs_session s = random_session(i, LAUNCH_LOS);
      check_serial(s, 1'b1);
      check_serial(s, 1'b0);
    end
    for (int i = 0; i < 24; i++) begin
      lhs_session s = random_session(i, LAUNCH_LOC);
      check_serial(s, 1'b0);
    end
    tb_info($sformatf("model: %0d of 48 LOS and %0d of 24 LOC sessions change their signature with late captures",
                      late_differs, loc_late_differs));
    tb_check(late_differs != 0, "model: no LOS session changed its signature with its captures late");
    tb_check(loc_late_differs != 0, "model: no LOC session changed its signature with its pairs stretched");
    check_refusal();
    check_pricing();
    check_registers();
  endtask

  function lhs_session random_session(int i, launch_e l);
    lhs_session s = new();
    s.max_len      = (i < 4) ? i + 1 : 40;
    s.max_patterns = 12;
    if (!s.randomize()) begin
      tb_error("session randomization failed");
    end
    s.set_launch(l);
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // One pattern worked out by hand
  // ---------------------------------------------------------------------------

  // Two cells, one pattern, ORDER FULL. After the first shift the chains
  // hold {in0, init0}, and the launch edge makes them {in1, in0}. A slow
  // node at cell 1 of a full-rate chain where init0 and in0 differ shows
  // init0 to the at-speed capture. The response is unloaded cell 1 first.
  task check_hand();
    lhs_session   s;
    lhs_part_func f;
    lhs_dp_state  st;
    logic [255:0] in0;
    logic [255:0] in1;
    logic [255:0] init0;
    logic [255:0] seen[2];
    logic [255:0] late[2];
    logic [63:0]  sig_fast;
    logic [63:0]  sig_late;
    int           c0;

    s = new();
    s.max_len      = 2;
    s.max_patterns = 1;
    if (!s.randomize() with {
          chain_len == 2;
          pattern_count == 1;
          order == CAPTURE_FULL;
          mode == TOGGLE_PLAIN;
          mask_mode == MASK_NONE;
          reseed == 0;
          flush == 0;
          x_enable == 0;
        }) begin
      tb_error("session randomization failed");
    end
    s.set_launch(LAUNCH_LOS);
    f = new(s.part, env.seed ^ 64'h77);

    st = new();
    st.load(s);
    st.begin_load();
    in0   = st.shift_input();
    in1   = st.shift_input();
    init0 = f.initial_cell(0);

    // A full-rate chain whose cell 1 changes at the launch edge
    c0 = -1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (!c[4] && init0[c] != in0[c]) begin
        c0 = c;
        break;
      end
    end
    if (c0 < 0) begin
      tb_error("model: hand case found no full-rate chain changing at the launch edge");
      return;
    end
    f.slow_chain = '{c0};
    f.slow_cell  = '{1};
    f.slow_rise  = '{in0[c0]};

    seen[0] = in1;
    seen[1] = in0;
    seen[1][c0] = init0[c0];
    hand_capture(f, seen, '{in1, in0});
    late[0] = in1;
    late[1] = in0;
    hand_capture(f, late, '{in1, in0});

    sig_fast = lhs_dp_state::misr_next(lhs_dp_state::misr_next('0, lhs_dp_state::compact(seen[1])),
                                       lhs_dp_state::compact(seen[0]));
    sig_late = lhs_dp_state::misr_next(lhs_dp_state::misr_next('0, lhs_dp_state::compact(late[1])),
                                       lhs_dp_state::compact(late[0]));

    lhs_ref_model::predict(s, f);
    tb_check(s.exp_loads.size() == 1 && s.exp_loads[0][0] == in1 && s.exp_loads[0][1] == in0,
             "model: hand case load differs");
    tb_check(s.exp_signature == sig_fast,
             $sformatf("model: hand case LOS signature %016h, worked out %016h", s.exp_signature, sig_fast));
    tb_check(s.exp_windows.size() == 1 && s.exp_windows[0] == sig_fast, "model: hand case window differs");
    tb_check(sig_late != sig_fast, "model: hand case late capture gives the at-speed signature");

    // The same pattern as LOC captures a full-rate pair instead
    s.set_launch(LAUNCH_LOC);
    lhs_ref_model::predict(s, f);
    tb_check(s.exp_signature != sig_fast, "model: hand case gives the same signature under LOC and LOS");
  endtask

  // One full-rate capture written out from the capture function's
  // definition. cells holds the values the capture sees and takes the
  // result, held holds the values the half-rate cells keep.
  function void hand_capture(lhs_part_func f, ref logic [255:0] cells[2], input logic [255:0] held[2]);
    logic [255:0] nv[2];
    for (int i = 0; i < 2; i++) begin
      logic [255:0] a = cells[i];
      logic [255:0] b = cells[(i + 1) % 2];
      for (int c = 0; c < NUM_CHAINS; c++) begin
        bit v = a[c] ^ (b[c] & a[(c + 3) % 256]) ^ a[(c + 255) % 256] ^ f.key[i][c];
        nv[i][c] = c[4] ? held[i][c] : v;
      end
    end
    cells = nv;
  endfunction

  // ---------------------------------------------------------------------------
  // Serial runs
  // ---------------------------------------------------------------------------

  // The session shifted cell by cell through a partition model's chains,
  // with the flush, the launch edge and the captures in port order. With
  // at_speed clear every capture sees the launch late, as one cycle off
  // would.
  task check_serial(lhs_session s, bit at_speed);
    lhs_part_model pm;
    lhs_dp_state   st;
    lhs_part_func  f;
    logic [255:0]  cells[];
    logic [255:0]  xs[];
    logic [255:0]  pre_c[];
    logic [255:0]  pre_x[];
    logic [255:0]  mask;
    logic [63:0]   windows[$];
    int unsigned   len;
    int unsigned   seed_index;
    int unsigned   win_size;
    bit            have_resp;
    bit            same;

    f = env.funcs[s.part];
    s.cover_x(f.x_chains());
    lhs_ref_model::predict(s, f);
    if (s.los_refused()) begin
      return;
    end
    tb_check(!s.exp_x_leak, "model: X reaches the compactor through a covering mask");
    pm = new(null, s.part, f);
    pm.set_length(s.chain_len);
    st = new();
    st.load(s);
    len        = s.chain_len;
    win_size   = 1 << s.window_exp;
    seed_index = 0;
    have_resp  = 1'b0;
    mask       = '0;

    // PAR-16 flush, not compacted
    if (s.flush) begin
      for (int unsigned k = 0; k < len + 4; k++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          pm.shift_group(g, ((k % 4) >= 2) ? '1 : '0);
        end
      end
    end

    for (int unsigned n = 0; n < s.pattern_count; n++) begin
      if (s.reseed) begin
        st.reseed(s.seeds[seed_index++]);
        if (s.mask_mode == MASK_PRPG) begin
          st.mask_reseed(s.seeds[seed_index++]);
        end
      end
      st.begin_load();
      for (int unsigned k = 0; k < len; k++) begin
        logic [255:0] vin = st.shift_input();
        logic [255:0] out = pm.scan_out();
        logic [255:0] xo  = '0;
        for (int c = 0; c < 256; c++) begin
          xo[c] = (out[c] === 1'bx);
        end
        if (have_resp) begin
          st.unload(out & ~xo, xo, mask, s);
        end
        if (k == len - 1) begin
          pm.get_cells(pre_c, pre_x);
        end
        for (int g = 0; g < NUM_GROUPS; g++) begin
          pm.shift_group(g, vin[g*16+:16]);
        end
      end
      if (have_resp && ((n % win_size) == 0 || n == s.pattern_count)) begin
        windows.push_back(st.misr);
      end
      pm.get_cells(cells, xs);
      for (int i = 0; i < len; i++) begin
        if (cells[i] !== s.exp_loads[n][i]) begin
          tb_error($sformatf("model: serial load of pattern %0d cell %0d differs (%s)", n, i, s.describe()));
          break;
        end
      end
      tb_checks++;
      if (s.is_los()) begin
        if (s.order != CAPTURE_HALF) begin
          f.pulse(cells, xs, len, 1'b0, s.x_enable, pre_c, pre_x, at_speed);
        end
        if (s.order != CAPTURE_FULL) begin
          f.pulse(cells, xs, len, 1'b1, s.x_enable, pre_c, pre_x, at_speed);
        end
      end else begin
        case (s.order)
          CAPTURE_FULL:      serial_pair(f, cells, xs, len, 1'b0, s.x_enable, at_speed);
          CAPTURE_HALF:      serial_pair(f, cells, xs, len, 1'b1, s.x_enable, at_speed);
          CAPTURE_FULL_HALF: begin
            serial_pair(f, cells, xs, len, 1'b0, s.x_enable, at_speed);
            serial_pair(f, cells, xs, len, 1'b1, s.x_enable, at_speed);
          end
          default: begin
            serial_pair(f, cells, xs, len, 1'b1, s.x_enable, at_speed);
            serial_pair(f, cells, xs, len, 1'b0, s.x_enable, at_speed);
          end
        endcase
      end
      pm.put_cells(cells, xs);
      have_resp = 1'b1;
      mask      = st.pattern_mask(s, n);
    end
    for (int unsigned k = 0; k < len; k++) begin
      logic [255:0] out = pm.scan_out();
      logic [255:0] xo  = '0;
      for (int c = 0; c < 256; c++) begin
        xo[c] = (out[c] === 1'bx);
      end
      st.unload(out & ~xo, xo, mask, s);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        pm.shift_group(g, '0);
      end
    end
    windows.push_back(st.misr);

    same = windows.size() == s.exp_windows.size() && st.misr == s.exp_signature;
    foreach (windows[i]) begin
      if (i < s.exp_windows.size() && windows[i] != s.exp_windows[i]) begin
        same = 1'b0;
      end
    end
    if (!at_speed) begin
      if (s.is_los()) begin
        late_differs += !same;
      end else begin
        loc_late_differs += !same;
      end
      return;
    end
    tb_check(same, $sformatf("model: serial run differs from the block model: signature %016h, block %016h (%s)",
                             st.misr, s.exp_signature, s.describe()));
  endtask

  // A LOC pair with its capture at speed or late
  function void serial_pair(lhs_part_func f, ref logic [255:0] cells[], ref logic [255:0] xs[],
                            input int unsigned len, input bit half, input bit x_enable, input bit at_speed);
    logic [255:0] pre_c[] = cells;
    logic [255:0] pre_x[] = xs;
    f.pulse(cells, xs, len, half, x_enable, pre_c, pre_x, 1'b0);
    f.pulse(cells, xs, len, half, x_enable, pre_c, pre_x, at_speed);
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor check, pricing and registers
  // ---------------------------------------------------------------------------

  // LOS with ORDER HALF_FULL ends as BAD_DESCRIPTOR and is never run
  task check_refusal();
    lhs_session s = random_session(1, LAUNCH_LOC);
    logic [31:0] w;
    s.order = CAPTURE_HALF_FULL;
    s.set_launch(LAUNCH_LOS);
    tb_check(s.order != CAPTURE_HALF_FULL, "model: set_launch kept ORDER HALF_FULL");
    s.order = CAPTURE_HALF_FULL;
    env.prepare(s);
    tb_check(s.exp_status == STATUS_BAD_DESCRIPTOR && s.exp_loads.size() == 0,
             $sformatf("model: LOS HALF_FULL predicted as status %0d with %0d loads", s.exp_status,
                       s.exp_loads.size()));
    w = env.cmd_word(s);
    tb_check(w[13] == 1'b1 && w[12] == 1'b0, $sformatf("model: CMD_PUSH word %08h of a LOS command", w));
    s.kind = KIND_MEMORY;
    w = env.template_word(s);
    tb_check(w[13] == 1'b1, $sformatf("model: memory template written as %08h", w));
    w = env.template_word(s, 1'b1);
    tb_check(w[13] == 1'b0 && w[12] == 1'b1, $sformatf("model: memory template stored as %08h", w));
    tb_check(s.stored_launch() == LAUNCH_LOC, "model: a memory command keeps LAUNCH");
  endtask

  // TOK-1 to TOK-3 written out with real arithmetic, LOS factors above and
  // below the LOC plain factor
  task check_pricing();
    int unsigned keep[NUM_MODES];
    keep = env.los_factor;
    for (int k = 0; k < 2; k++) begin
      for (int m = 0; m < NUM_MODES; m++) begin
        env.los_factor[m] = (k == 0) ? env.factor[m] + 3 : 1 + m;
      end
      for (int l = 0; l < NUM_LAUNCH; l++) begin
        for (int m = 0; m < NUM_MODES; m++) begin
          lhs_session  s = new();
          int unsigned f = (l == 0) ? env.factor[m] : env.los_factor[m];
          int unsigned floor_f = (f > env.factor[TOGGLE_PLAIN]) ? f : env.factor[TOGGLE_PLAIN];
          s.part   = 5'(m + 4 * l);
          s.mode   = toggle_mode_e'(m);
          s.launch = launch_e'(l);
          for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
            int unsigned want = int'($ceil(real'(env.base[s.part]) * real'(f) * real'(RATE_TABLE[d]) / 128.0));
            tb_check(env.session_cost(s, d) == want,
                     $sformatf("model: price of launch %0d mode %0d at divider %0d is %0d, expected %0d", l, m, d,
                               env.session_cost(s, d), want));
          end
          tb_check(env.start_cost(s) == int'($ceil(real'(env.base[s.part]) * real'(floor_f) / 8.0)),
                   $sformatf("model: TOK-3 start cost of launch %0d mode %0d is %0d", l, m, env.start_cost(s)));
        end
      end
    end
    env.los_factor = keep;
  endtask

  // MODE_FACTOR and MODE_FACTOR_IF: eight entries each, reset 8, 4, 2, 1
  // for both launch kinds
  task check_registers();
    lhs_env::reg_reset_t regs[$];
    int unsigned         found = 0;
    env.reset_values(regs);
    foreach (regs[i]) begin
      for (int n = 0; n < 2 * NUM_LAUNCH * NUM_MODES; n++) begin
        logic [11:0] a = lhs_env::R_MODE_FACTOR + ((n >= 8) ? lhs_env::R_IN_FORCE : 12'h0) + 12'((n % 8) * 4);
        if (regs[i].addr == a) begin
          found++;
          tb_check(regs[i].value == 32'(8 >> (n % 4)),
                   $sformatf("model: reset value of 0x%03h is %0d", a, regs[i].value));
        end
      end
    end
    tb_check(found == 16, $sformatf("model: %0d of 16 mode factor registers have a reset value", found));
  endtask

endclass

function automatic lhs_test_base lhs_los_selftest(string name, lhs_env env);
  lhs_test_los_model t = new(env, name);
  return t;
endfunction

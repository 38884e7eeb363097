// =============================================================================
// lhs_tb_model.svh
// Transaction-level reference model of a session
// =============================================================================

class lhs_ref_model;

  // ===========================================================================
  // Tokens
  // ===========================================================================

  static function int unsigned rate(int unsigned div);
    return (256 + div - 1) / div;
  endfunction

  static function int unsigned cost(int unsigned base, int unsigned factor, int unsigned div);
    return (base * factor * rate(div) + 127) / 128;
  endfunction

  // MBS-8
  static function int unsigned mem_cost(int unsigned mbase, int unsigned div);
    return (mbase * rate(div) + 15) / 16;
  endfunction

  // ===========================================================================
  // Session prediction
  // ===========================================================================

  // Runs the whole session on the model's own copy of the chains and fills
  // the expected loads, window signatures, final signature and flush result.
  static function void predict(lhs_session s, lhs_part_func f);
    lhs_dp_state  st;
    int unsigned  len;
    int unsigned  n_pat;
    int unsigned  win_size;
    logic [255:0] cells[];
    logic [255:0] xs[];
    logic [255:0] resp[];
    logic [255:0] resp_x[];
    logic [255:0] unload_mask;
    bit           have_resp;
    int unsigned  seed_index;
    logic [255:0] prev_in;
    logic [255:0] pre_c[];
    logic [255:0] pre_x[];
    logic [255:0] first_cell;

    len      = int'(s.chain_len);
    n_pat    = int'(s.pattern_count);
    win_size = 1 << s.window_exp;
    st       = new();
    st.load(s);
    cells    = new[len];
    xs       = new[len];
    foreach (cells[i]) begin
      cells[i] = '0;
      xs[i]    = '0;
    end
    have_resp      = 1'b0;
    seed_index     = 0;
    unload_mask    = '0;
    s.exp_loads.delete();
    s.exp_windows.delete();
    s.exp_toggles        = 0;
    s.exp_masked_unloads = 0;
    s.exp_x_leak   = 1'b0;

    // exp_flush_pass is 1 unless a flush ran and failed, which is what the
    // session's PASS needs. The record's FLUSH_PASS is 0 without the flush.
    s.exp_flush_pass  = !(s.flush && s.broken_chain >= 0);
    s.exp_flush_chain = s.exp_flush_pass ? 8'h0 : 8'(s.broken_chain);
    s.exp_signature   = '0;
    s.exp_prpg        = '0;

    // The descriptor check refuses the session before the partition moves
    if (s.los_refused()) begin
      return;
    end

    // Cell 0 before the first load, which a LOS launch of a one-cell-short
    // load still holds in the last cell
    first_cell = s.flush ? flush_cell(len, 0) : f.initial_cell(0);

    for (int unsigned n = 0; n < n_pat; n++) begin
      // Pattern start
      if (s.reseed) begin
        st.reseed(s.seeds[seed_index]);
        seed_index++;
        if (s.mask_mode == MASK_PRPG) begin
          st.mask_reseed(s.seeds[seed_index]);
          seed_index++;
        end
      end

      // Load of pattern n overlaps the unload of pattern n - 1
      st.begin_load();
      for (int unsigned k = 0; k < len; k++) begin
        // Before the LOS launch edge the inputs so far sit one cell nearer
        // the scan input and the last cell still holds response cell 0
        if (s.is_los() && k == len - 1) begin
          pre_c = new[len];
          pre_x = new[len];
          for (int unsigned j = 0; j + 1 < len; j++) begin
            pre_c[j] = cells[j + 1];
            pre_x[j] = '0;
          end
          pre_c[len - 1] = have_resp ? resp[0] : first_cell;
          pre_x[len - 1] = have_resp ? resp_x[0] : '0;
        end
        cells[len - 1 - k] = st.shift_input();
        xs[len - 1 - k]    = '0;
        if (n != 0 || k != 0) begin
          s.exp_toggles += $countones(cells[len - 1 - k] ^ prev_in);
        end
        prev_in = cells[len - 1 - k];
        if (have_resp) begin
          st.unload(resp[len - 1 - k], resp_x[len - 1 - k], unload_mask, s);
        end
      end
      if (have_resp) begin
        pattern_unloaded(st, s, n - 1, n_pat, win_size);
      end
      s.exp_loads.push_back(cells);

      if (s.is_los()) begin
        los_window(s, f, cells, xs, pre_c, pre_x);
      end else begin
        loc_window(s, f, cells, xs);
      end
      resp        = cells;
      resp_x      = xs;
      have_resp   = 1'b1;
      unload_mask = st.pattern_mask(s, n);
      if (&unload_mask) begin
        s.exp_masked_unloads++;
      end
    end

    // Final unload
    for (int unsigned k = 0; k < len; k++) begin
      st.unload(resp[len - 1 - k], resp_x[len - 1 - k], unload_mask, s);
    end
    pattern_unloaded(st, s, n_pat - 1, n_pat, win_size);
    s.exp_signature = st.misr;
    s.exp_prpg      = st.prpg;
    s.exp_x_leak    = st.x_leak;
  endfunction

  // ===========================================================================
  // Capture windows
  // ===========================================================================

  // A LOC pair: the launch pulse, then the capture one domain period later
  static function void loc_pair(lhs_part_func f, ref logic [255:0] cells[], ref logic [255:0] xs[],
                                input int unsigned len, input bit half, input bit x_enable);
    logic [255:0] pre_c[] = cells;
    logic [255:0] pre_x[] = xs;
    f.pulse(cells, xs, len, half, x_enable, pre_c, pre_x, 1'b0);
    f.pulse(cells, xs, len, half, x_enable, pre_c, pre_x, 1'b1);
  endfunction

  static function void loc_window(lhs_session s, lhs_part_func f, ref logic [255:0] cells[],
                                  ref logic [255:0] xs[]);
    int unsigned len = s.chain_len;
    case (s.order)
      CAPTURE_FULL:      loc_pair(f, cells, xs, len, 1'b0, s.x_enable);
      CAPTURE_HALF:      loc_pair(f, cells, xs, len, 1'b1, s.x_enable);
      CAPTURE_FULL_HALF: begin
        loc_pair(f, cells, xs, len, 1'b0, s.x_enable);
        loc_pair(f, cells, xs, len, 1'b1, s.x_enable);
      end
      default: begin
        loc_pair(f, cells, xs, len, 1'b1, s.x_enable);
        loc_pair(f, cells, xs, len, 1'b0, s.x_enable);
      end
    endcase
  endfunction

  // PAR-33: every pulse of a LOS window is at-speed against the launch edge,
  // and pre_c, pre_x hold the cells before it
  static function void los_window(lhs_session s, lhs_part_func f, ref logic [255:0] cells[],
                                  ref logic [255:0] xs[], input logic [255:0] pre_c[],
                                  input logic [255:0] pre_x[]);
    int unsigned len = s.chain_len;
    if (s.order != CAPTURE_HALF) begin
      f.pulse(cells, xs, len, 1'b0, s.x_enable, pre_c, pre_x, 1'b1);
    end
    if (s.order != CAPTURE_FULL) begin
      f.pulse(cells, xs, len, 1'b1, s.x_enable, pre_c, pre_x, 1'b1);
    end
  endfunction

  // PAR-16: cell i after the flush of a chain of len cells
  static function logic [255:0] flush_cell(int unsigned len, int unsigned i);
    return (((len + 3 - i) % 4) >= 2) ? '1 : '0;
  endfunction

  // PAR-33: pulses of a LOS window as the partition model logs them, each
  // letter with its cycles from the first cycle of the window or the pulse
  // before it
  static function string los_pulses(capture_order_e order);
    case (order)
      CAPTURE_FULL:      return "F0,";
      CAPTURE_HALF:      return "H1,";
      CAPTURE_FULL_HALF: return "F0,H1,";
      default:           return "";
    endcase
  endfunction

  // A window closes every win_size patterns and after the last one
  static function void pattern_unloaded(lhs_dp_state st, lhs_session s, int unsigned n,
                                        int unsigned n_pat, int unsigned win_size);
    if (((n + 1) % win_size) == 0 || n + 1 == n_pat) begin
      s.exp_windows.push_back(st.misr);
    end
  endfunction

  // PAR-14: pulses of one window as letters and the cycles from the window
  // start or the previous pulse. Gaps marked 0 lie between pairs.
  static function void capture_pulses(capture_order_e order, output string letters,
                                      output int gaps[$]);
    gaps.delete();
    case (order)
      CAPTURE_FULL:      begin letters = "FF";   gaps = '{-1, 1};        end
      CAPTURE_HALF:      begin letters = "HH";   gaps = '{-1, 2};        end
      CAPTURE_FULL_HALF: begin letters = "FFHH"; gaps = '{-1, 1, 0, 2};  end
      default:           begin letters = "HHFF"; gaps = '{-1, 2, 0, 1};  end
    endcase
  endfunction

endclass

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
    s.exp_flush_pass  = !(s.flush && s.broken_chain >= 0);
    s.exp_flush_chain = s.exp_flush_pass ? 8'h0 : 8'(s.broken_chain);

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

      // Capture
      case (s.order)
        CAPTURE_FULL: begin
          repeat (2) f.capture(cells, xs, len, 1'b0, s.x_enable);
        end
        CAPTURE_HALF: begin
          repeat (2) f.capture(cells, xs, len, 1'b1, s.x_enable);
        end
        CAPTURE_FULL_HALF: begin
          repeat (2) f.capture(cells, xs, len, 1'b0, s.x_enable);
          repeat (2) f.capture(cells, xs, len, 1'b1, s.x_enable);
        end
        default: begin
          repeat (2) f.capture(cells, xs, len, 1'b1, s.x_enable);
          repeat (2) f.capture(cells, xs, len, 1'b0, s.x_enable);
        end
      endcase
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

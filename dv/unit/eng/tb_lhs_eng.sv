// =============================================================================
// tb_lhs_eng.sv
// Partition engine at its link and partition ports
// =============================================================================

`timescale 1ns / 1ps

`include "lhs_tb_clock.svh"

module tb_lhs_eng;

  import lhs_pkg::*;
  import lhs_mbist_tb_pkg::*;

  localparam int unsigned PART    = 3;
  localparam int unsigned MAX_LEN = 16;
  localparam int unsigned DBG_W   = 224;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic    clk;
  logic    cclk;
  logic    tck;
  realtime eng_half     = 0.833;
  realtime central_half = 1.613;
  realtime tck_half     = 10.0;

  `LHS_TB_CLOCK(clk, eng_half)
  `LHS_TB_CLOCK(cclk, central_half)
  `LHS_TB_CLOCK(tck, tck_half)

  logic eng_rst_n;
  logic test_en;
  logic por_n;
  logic central_rst_n;
  logic trst_n;

  // ===========================================================================
  // Engine under test
  // ===========================================================================

  link_fwd_t             down_fwd;
  link_bwd_t             down_bwd;
  link_fwd_t             up_fwd;
  link_bwd_t             up_bwd;
  lhs_dbg_req_t          dbg_req;
  logic                  dbg_tdo;
  logic                  quiesce_req;
  logic                  quiesce_ack;
  logic                  clamp;
  logic                  part_reset;
  logic                  scan_en;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                  capture_full;
  logic                  capture_half;
  logic [NUM_CHAINS-1:0] chain_in;
  logic [NUM_CHAINS-1:0] chain_out;
  logic                  mem_en;
  logic [MEM_IDX_W-1:0]  mem_id;
  logic [MEM_ADDR_W-1:0] mem_addr;
  logic                  mem_we;
  logic                  mem_re;
  logic [MEM_DATA_W-1:0] mem_wdata;
  logic [MEM_DATA_W-1:0] mem_rdata;
  logic                  rep_we;
  logic [MEM_IDX_W-1:0]  rep_id;
  logic [REPAIR_W-1:0]   rep_data;

  lhs_eng #(
    .PART (PART)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (eng_rst_n),
    .por_ni         (por_n),
    .test_en_i      (test_en),
    .down_fwd_i     (down_fwd),
    .down_bwd_o     (down_bwd),
    .up_fwd_o       (up_fwd),
    .up_bwd_i       (up_bwd),
    .tck_i          (tck),
    .trst_ni        (trst_n),
    .dbg_req_i      (dbg_req),
    .dbg_tdo_o      (dbg_tdo),
    .quiesce_req_o  (quiesce_req),
    .quiesce_ack_i  (quiesce_ack),
    .clamp_o        (clamp),
    .part_reset_o   (part_reset),
    .scan_en_o      (scan_en),
    .shift_en_o     (shift_en),
    .capture_full_o (capture_full),
    .capture_half_o (capture_half),
    .chain_in_o     (chain_in),
    .chain_out_i    (chain_out),
    .mem_en_o       (mem_en),
    .mem_id_o       (mem_id),
    .mem_addr_o     (mem_addr),
    .mem_we_o       (mem_we),
    .mem_re_o       (mem_re),
    .mem_wdata_o    (mem_wdata),
    .mem_rdata_i    (mem_rdata),
    .rep_we_o       (rep_we),
    .rep_id_o       (rep_id),
    .rep_data_o     (rep_data)
  );

  // ===========================================================================
  // Central link end
  // ===========================================================================

  logic     dn_valid;
  lhs_msg_t dn_data;
  logic     dn_ready;
  logic     dn_up;
  logic     up_valid;
  lhs_msg_t up_data;
  logic     up_up;

  lhs_link_fifo_wr u_down_wr (
    .clk_i      (cclk),
    .rst_ni     (central_rst_n),
    .wr_valid_i (dn_valid),
    .wr_data_i  (dn_data),
    .wr_ready_o (dn_ready),
    .link_up_o  (dn_up),
    .fwd_o      (down_fwd),
    .bwd_i      (down_bwd)
  );

  lhs_link_fifo_rd u_up_rd (
    .clk_i      (cclk),
    .rst_ni     (central_rst_n),
    .rd_valid_o (up_valid),
    .rd_data_o  (up_data),
    .rd_ready_i (1'b1),
    .link_up_o  (up_up),
    .fwd_i      (up_fwd),
    .bwd_o      (up_bwd)
  );

  lhs_msg_t down_q[$];

  always @(negedge cclk) begin
    dn_valid <= (down_q.size() != 0) && central_rst_n;
    if (down_q.size() != 0) begin
      dn_data <= down_q[0];
    end
  end

  always @(posedge cclk) begin
    if (dn_valid && dn_ready && (down_q.size() != 0)) begin
      void'(down_q.pop_front());
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned     errors;
  int unsigned     checks;
  longint unsigned cycle;
  string           test_name;
  int              seed;

  function automatic void fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  function automatic void check(input bit cond, input string msg);
    checks++;
    if (!cond) begin
      fail(msg);
    end
  endfunction

  // ===========================================================================
  // Central model: every up message is taken and classified
  // ===========================================================================

  iso_msg_t        iso_hist[$];
  int unsigned     rate_done_count[int];
  rate_msg_t       rate_done_msg[int];
  logic [3:0]      rate_done_tag[int];
  int unsigned     loaded_count;
  int unsigned     stall_count;
  logic [7:0]      stall_epoch;
  bit              stall_resumed;
  int unsigned     seed_cred_sum;
  int unsigned     exp_cred_sum;
  int unsigned     tag_seed_cred[16];
  int unsigned     tag_seed_sent[16];
  logic [63:0]     result_beat[$];
  int unsigned     done_count;
  int unsigned     aborted_count;
  logic [63:0]     aborted_payload[$];
  logic [3:0]      aborted_tag[$];
  int unsigned     order_errors;
  bit              paused_seen;
  bit              aborted_after_done;
  longint unsigned stall_cycle;
  longint unsigned last_capture_cycle;
  int unsigned     windows_held;
  bit              mem_expected;
  bit              mem_port_seen;
  logic [63:0]     mem_done_payload;
  longint unsigned rate_applied_at[$];

  always @(posedge cclk) begin
    if (up_valid) begin
      unique case (up_kind_e'(up_data.kind))
        UP_ISO_STATUS: iso_hist.push_back(iso_msg_t'(up_data.payload));
        UP_RATE_DONE: begin
          rate_msg_t m;
          m = rate_msg_t'(up_data.payload);
          if (!rate_done_count.exists(int'(m.seq))) begin
            rate_done_count[int'(m.seq)] = 0;
          end
          rate_done_count[int'(m.seq)]++;
          rate_done_msg[int'(m.seq)] = m;
          rate_done_tag[int'(m.seq)] = up_data.tag;
          if (!m.no_effect) begin
            rate_applied_at.push_back(cycle);
          end
          if (!m.no_effect && m.rate.pause) begin
            paused_seen = 1'b1;
          end
        end
        UP_LOADED:    loaded_count++;
        UP_STALL: begin
          // The engine stays paused after UP_STALL until it is resumed with
          // the new epoch, so a second UP_STALL before that resume is a
          // second self-pause of one stall.
          if (stall_count != 0 && !stall_resumed) begin
            fail($sformatf("UP_STALL with epoch %0d before a resume of epoch %0d",
                           up_data.payload[7:0], stall_epoch));
          end
          if (up_data.payload[7:0] != stall_epoch + 8'd1) begin
            fail($sformatf("UP_STALL with epoch %0d after epoch %0d", up_data.payload[7:0],
                           stall_epoch));
          end
          stall_resumed = 1'b0;
          stall_count++;
          stall_cycle = cycle;
          stall_epoch = up_data.payload[7:0];
          paused_seen = 1'b1;
        end
        UP_SEED_CRED: begin
          seed_cred_sum += int'(up_data.payload[15:0]);
          tag_seed_cred[up_data.tag] += int'(up_data.payload[15:0]);
        end
        UP_EXP_CRED:  exp_cred_sum += int'(up_data.payload[15:0]);
        UP_RESULT: begin
          if (result_beat.size() >= (mem_expected ? 1 : RESULT_WORDS)) begin
            order_errors++;
          end
          result_beat.push_back(up_data.payload);
        end
        UP_DONE: begin
          if (mem_expected) begin
            // A memory session reports one RESULT word and never LOADED
            if (result_beat.size() != 1 || loaded_count != 0) begin
              order_errors++;
            end
            mem_done_payload = up_data.payload;
          end else if (result_beat.size() != RESULT_WORDS || loaded_count == 0) begin
            order_errors++;
          end
          done_count++;
        end
        UP_MEM_RESULT: mem_result_word(up_data.tag, up_data.payload);
        UP_REPAIR:     mem_repair_msg(up_data.tag, up_data.payload);
        UP_ABORTED: begin
          aborted_after_done = (done_count != 0);
          aborted_count++;
          aborted_payload.push_back(up_data.payload);
          aborted_tag.push_back(up_data.tag);
        end
        default: order_errors++;
      endcase
    end
  end

  function automatic void clear_model();
    iso_hist.delete();
    rate_done_count.delete();
    rate_done_msg.delete();
    rate_done_tag.delete();
    result_beat.delete();
    aborted_payload.delete();
    aborted_tag.delete();
    loaded_count  = 0;
    stall_count   = 0;
    stall_epoch   = '0;
    stall_resumed = 1'b0;
    seed_cred_sum = 0;
    exp_cred_sum  = 0;
    done_count    = 0;
    aborted_count = 0;
    order_errors  = 0;
    paused_seen   = 1'b0;
    rate_applied_at.delete();
    clear_mem_model();
  endfunction

  // ===========================================================================
  // Partition model
  // ===========================================================================

  int unsigned       chain_len;
  int unsigned       ack_delay;
  bit                ack_never;
  bit                stuck_enable;
  int unsigned       stuck_chain;
  logic [MAX_LEN-1:0] chains [NUM_CHAINS];
  int unsigned       ack_count;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      chain_out[c] = chains[c][chain_len - 1];
    end
    if (stuck_enable) begin
      chain_out[stuck_chain] = 1'b0;
    end
  end

  // Quiesce acknowledge after a delay, withdrawn after the request falls
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      quiesce_ack <= 1'b0;
      ack_count   <= 0;
    end else if (quiesce_req != quiesce_ack && !(ack_never && quiesce_req)) begin
      if (ack_count >= ack_delay) begin
        quiesce_ack <= quiesce_req;
        ack_count   <= 0;
      end else begin
        ack_count <= ack_count + 1;
      end
    end else begin
      ack_count <= 0;
    end
  end

  // Scan chains: a group shifts on the edge where its enable is high. In
  // LOC the second pulse of a pair captures, in LOS every pulse does.
  bit launch_pending;
  bit model_los;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (shift_en[c / 16]) begin
        chains[c] <= {chains[c][MAX_LEN-2:0], chain_in[c]};
      end else if ((capture_full || capture_half) && (launch_pending || model_los)) begin
        // Capture mixes in a neighbour chain so that the compactor sees
        // unrelated values
        chains[c] <= {chains[c][MAX_LEN-2:0], chains[c][MAX_LEN-1]}
                   ^ chains[(c * 37 + 11) % NUM_CHAINS] ^ MAX_LEN'(c * 2654435761);
      end
    end
    if ((capture_full || capture_half) && !model_los) begin
      launch_pending <= !launch_pending;
    end
  end

  // ===========================================================================
  // Port checker
  // ===========================================================================

  // Dividers the engine may use: the one confirmed and one in flight
  bit [DIV_MAX:0]    div_ok;
  bit                pause_hold;
  bit                expect_flush;
  int unsigned       dead_before;
  int unsigned       dead_after;
  capture_order_e    order;
  bit                window_exact;
  bit                window_this_exact;
  bit                window_tail_exact;

  int unsigned       period_start;
  bit                in_period;
  logic [NUM_CHAINS-1:0] period_in;
  int unsigned       fire_at [NUM_GROUPS];
  bit [NUM_GROUPS-1:0] fired;
  int unsigned       periods;
  longint unsigned   last_period_end;
  int unsigned       period_divs[int];
  int unsigned       shifts [NUM_GROUPS];
  int unsigned       windows_seen;
  int unsigned       loads_checked;
  string             window_str;
  bit                in_window;
  bit                window_paused;
  bit                paused_since_end;
  bit                first_load;
  bit                loads_done_for_window;
  longint unsigned   first_shift_cycle;
  longint unsigned   last_shift_cycle;
  logic              scan_en_q;
  logic              clamp_q;
  logic              reset_q;
  logic              req_q;
  longint unsigned   reset_fall_cycle;
  longint unsigned   clamp_fall_cycle;
  longint unsigned   req_fall_cycle;
  longint unsigned   reset_rise_cycle;

  // Launch-off-shift: launch edges, their window pulses and the launch
  // period lengths, checked once the session has ended against the rates
  // applied meanwhile
  longint unsigned   period_first;
  longint unsigned   last_launch_cycle;
  int unsigned       launches;
  longint unsigned   launch_at[$];
  int unsigned       launch_len[$];
  bit [DIV_MAX:0]    launch_divs[$];
  rate_t             rate_seen_q;
  longint unsigned   rate_restart_cycle;
  int unsigned       launch_restarts;

  // MISR of the response model: a 64-stage ring, stage i taking stage i + 1
  // and, at the injection stages, also its source stage; the compacted
  // outputs of one unload period are added after the step.
  logic [MISR_W-1:0]     model_misr;
  logic [NUM_CHAINS-1:0] period_out;

  function automatic logic [MISR_W-1:0] misr_step(input logic [MISR_W-1:0] m,
                                                  input logic [MISR_W-1:0] d);
    logic [MISR_W-1:0] r;
    for (int i = 0; i < MISR_W; i++) begin
      r[i] = m[(i + 1) % MISR_W];
      if (lhs_tables_pkg::MISR_INJ_MASK[i]) begin
        r[i] ^= m[lhs_tables_pkg::MISR_INJ_SRC[i]];
      end
    end
    return r ^ d;
  endfunction

  // Stimulus model: before every load period the chain inputs take the phase
  // shifter of the PRPG, which then steps
  logic [PRPG_W-1:0]     model_prpg;
  logic [NUM_CHAINS-1:0] model_chain_in;
  bit                    model_new_load;
  bit                    model_plain;
  bit                    model_reseed;
  int unsigned           model_load;
  int unsigned           model_period;
  int unsigned           model_patterns;
  int unsigned           stim_checked;

  function automatic logic [PRPG_W-1:0] prpg_step(input logic [PRPG_W-1:0] v);
    logic [PRPG_W-1:0] r;
    for (int i = 0; i < PRPG_W; i++) begin
      r[i] = v[(i + 1) % PRPG_W];
      if (lhs_tables_pkg::PRPG_INJ_MASK[i]) begin
        r[i] ^= v[lhs_tables_pkg::PRPG_INJ_SRC[i]];
      end
    end
    return r;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] phase_shift(input logic [PRPG_W-1:0] v);
    logic [NUM_CHAINS-1:0] o;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o[c] = v[lhs_tables_pkg::PS_TAP_A[c]] ^ v[lhs_tables_pkg::PS_TAP_B[c]]
           ^ v[lhs_tables_pkg::PS_TAP_C[c]];
    end
    return o;
  endfunction

  // Seeds as sent by load_session
  function automatic logic [63:0] seed_of(input int unsigned n);
    return 64'hA5A5_0000_0000_0000 | 64'(n);
  endfunction

  // Chain inputs at the first cycle of every shift period
  function automatic void check_chain_in();
    logic [NUM_CHAINS-1:0] want;
    bit                    flushing;
    flushing = expect_flush && (model_period < chain_len + 4);
    if (flushing) begin
      want = {NUM_CHAINS{model_period[1]}};
    end else if (model_load >= model_patterns) begin
      want = model_chain_in;
    end else begin
      if (model_new_load && model_reseed) begin
        model_prpg = seed_of(model_load);
      end
      model_new_load = 1'b0;
      model_chain_in = phase_shift(model_prpg);
      model_prpg     = prpg_step(model_prpg);
      want           = model_chain_in;
    end
    if (model_plain || flushing) begin
      checks++;
      stim_checked++;
      if (chain_in != want) begin
        fail($sformatf("period %0d of load %0d: chain inputs %h, model %h", model_period,
                       model_load, chain_in, want));
      end
    end
    model_period++;
  endfunction

  function automatic logic [MISR_W-1:0] compact(input logic [NUM_CHAINS-1:0] v);
    return v[63:0] ^ v[127:64] ^ v[191:128] ^ v[255:192];
  endfunction

  function automatic string expected_pairs(input capture_order_e o);
    unique case (o)
      CAPTURE_FULL:      return "FF";
      CAPTURE_HALF:      return "H.H";
      CAPTURE_FULL_HALF: return "FFH.H";
      default:           return "H.HFF";
    endcase
  endfunction

  // Checks one capture window string: dead cycles, pairs, dead cycles
  function automatic void check_window(input string s);
    string pairs;
    string core;
    int    first;
    int    last;
    int    pos;
    pairs = expected_pairs(order);
    first = -1;
    last  = -1;
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] != ".") begin
        if (first < 0) first = i;
        last = i;
      end
    end
    check(first >= 0, $sformatf("capture window without pulses '%s'", s));
    if (first < 0) return;
    if (first != int'(dead_before) || s.substr(first, last) != pairs) windows_held++;
    check(s.len() - 1 - last >= int'(dead_after),
          $sformatf("dead cycles after the pairs in '%s'", s));
    if (window_this_exact && window_tail_exact) begin
      check(s.len() - 1 - last == int'(dead_after) + 4,
            $sformatf("%0d idle cycles after the pairs in '%s'", s.len() - 1 - last, s));
    end
    if (window_this_exact) begin
      check(first == int'(dead_before), $sformatf("dead cycles before the pairs in '%s'", s));
      core = s.substr(first, last);
      check(core == pairs, $sformatf("capture pairs '%s', expected '%s'", core, pairs));
    end else begin
      // Pauses may add idle cycles before a launch, never inside a pair
      check(first >= int'(dead_before), $sformatf("dead cycles before the pairs in '%s'", s));
      pos = first;
      for (int p = 0; p < pairs.len(); ) begin
        string unit_s;
        unit_s = (pairs[p] == "F") ? "FF" : "H.H";
        while (pos < s.len() && s[pos] == ".") pos++;
        check(s.substr(pos, pos + unit_s.len() - 1) == unit_s,
              $sformatf("pair %s split in '%s'", unit_s, s));
        pos += unit_s.len();
        p += unit_s.len();
      end
    end
  endfunction

  // LOS window: single pulses in its first and second cycles. No pause can
  // move them, so only the tail after the last pulse may grow.
  function automatic string expected_los(input capture_order_e o);
    unique case (o)
      CAPTURE_FULL: return "F";
      CAPTURE_HALF: return ".H";
      default:      return "FH";
    endcase
  endfunction

  function automatic void check_los_window(input string s);
    string core;
    int    last;
    core = expected_los(order);
    last = -1;
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] != ".") last = i;
    end
    check(s.len() >= core.len() && s.substr(0, core.len() - 1) == core,
          $sformatf("LOS window '%s', expected pulses '%s'", s, core));
    check(last == core.len() - 1, $sformatf("pulses after the LOS pulses in '%s'", s));
    check(s.len() - 1 - last >= int'(dead_after) + 4,
          $sformatf("%0d cycles after the LOS pulses in '%s'", s.len() - 1 - last, s));
    if (s.len() - 1 - last > int'(dead_after) + 4) windows_held++;
    if (window_this_exact && window_tail_exact) begin
      check(s.len() - 1 - last == int'(dead_after) + 4,
            $sformatf("%0d idle cycles after the LOS pulses in '%s'", s.len() - 1 - last, s));
    end
  endfunction

  // A launch edge: the last shift of a load, all groups at once
  function automatic void launch_edge();
    int unsigned want;
    int unsigned length;
    check_chain_in();
    if (in_period) fail("launch edge before the previous period closed");
    want = (first_load && expect_flush) ? 2 * chain_len + 4 : chain_len;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (shifts[g] + 1 != want) begin
        fail($sformatf("launch edge after %0d shifts of group %0d, expected %0d", shifts[g], g,
                       want - 1));
      end
      shifts[g]++;
    end
    period_out = chain_out;
    length     = int'(cycle - period_first + 1);
    // A session whose first load is a launch period alone starts shifting
    // at the first cycle of that period
    if (first_shift_cycle == cycle) first_shift_cycle = period_first;
    // A new divider or a resume inside the launch period starts it again,
    // and it then ends d + dead_before cycles after the restart
    if (rate_restart_cycle >= period_first) begin
      launch_restarts++;
      check(cycle == rate_restart_cycle + rate_seen_q.div + dead_before - 1,
            $sformatf("launch edge %0d cycles after a rate change, divider %0d",
                      cycle - rate_restart_cycle + 1, rate_seen_q.div));
    end
    check(length >= DIV_MIN + dead_before, $sformatf("launch period of %0d cycles", length));
    if (!pause_hold && !paused_since_end) begin
      launch_at.push_back(cycle);
      launch_len.push_back(length);
      launch_divs.push_back(div_ok);
    end
    periods++;
    launches++;
    last_period_end   = cycle;
    last_launch_cycle = cycle;
    paused_since_end  = 1'b0;
    if (loads_checked != 0) begin
      model_misr = misr_step(model_misr, compact(period_out));
    end
  endfunction

  // Launch period lengths: d + dead_before at a divider allowed then, unless
  // a rate was applied during the period, which may restart it
  function automatic void check_launches(input int unsigned patterns);
    int unsigned exact;
    check(launches == (model_los ? patterns : 0), $sformatf("%0d launch edges", launches));
    exact = 0;
    foreach (launch_at[i]) begin
      bit near_rate;
      near_rate = 1'b0;
      foreach (rate_applied_at[r]) begin
        if (rate_applied_at[r] + launch_len[i] + 2 >= launch_at[i]
            && rate_applied_at[r] <= launch_at[i] + 40) begin
          near_rate = 1'b1;
        end
      end
      if (!near_rate) begin
        exact++;
        check(launch_len[i] >= dead_before && launch_len[i] - dead_before <= DIV_MAX
              && launch_divs[i][launch_len[i] - dead_before],
              $sformatf("launch period of %0d cycles at %0d, dividers %b", launch_len[i],
                        launch_at[i], launch_divs[i]));
      end
    end
    check(!model_los || exact != 0, "a launch period without a rate change measured");
  endfunction

  // Memory and repair ports: quiet in a logic session, and isolated always
  always @(posedge clk) begin
    if (por_n) begin
      if (mem_en || mem_we || mem_re || (|mem_id) || (|mem_addr) || (|mem_wdata) || rep_we
          || (|rep_id) || (|rep_data)) begin
        mem_port_seen = 1'b1;
        if (!(quiesce_req && quiesce_ack && clamp && !part_reset)) begin
          fail("memory port activity while the partition is not isolated");
        end
        if (!mem_expected) begin
          fail("memory port activity in a logic session");
        end
      end
    end
  end

  always @(posedge clk) begin
    if (por_n) begin
      // Isolation
      if (scan_en || (|shift_en) || capture_full || capture_half) begin
        if (!(quiesce_req && quiesce_ack && clamp && !part_reset)) begin
          fail("scan activity while the partition is not isolated");
        end
      end
      if (pause_hold && ((|shift_en) || capture_full || capture_half)) begin
        fail("shift or capture while paused");
      end
      if (pause_hold) paused_since_end = 1'b1;
      if (part_reset && !clamp) fail("partition reset without clamp");
      if (clamp && !quiesce_req) fail("clamp without quiesce request");
      if ((capture_full || capture_half) && scan_en) fail("capture with scan enable high");
      if (capture_full || capture_half) last_capture_cycle = cycle;
      if ((|shift_en) && !scan_en) fail("shift with scan enable low");

      // Release ordering
      if (reset_q && !part_reset) reset_fall_cycle = cycle;
      if (!reset_q && part_reset) reset_rise_cycle = cycle;
      if (clamp_q && !clamp) begin
        clamp_fall_cycle = cycle;
        if (part_reset) fail("clamp removed before reset");
      end
      if (req_q && !quiesce_req) begin
        req_fall_cycle = cycle;
        if (clamp) fail("quiesce request removed before clamp");
      end
      // Only the held state clamps without an acknowledge, and it resets too
      if (!clamp_q && clamp && !quiesce_ack && !part_reset) fail("clamp before the acknowledge");
      reset_q <= part_reset;
      clamp_q <= clamp;
      req_q   <= quiesce_req;

      // The bench times the launch-period restart from the rate in force,
      // which is not seen at the ports
      if (u_dut.rate_in_force !== rate_seen_q) begin
        if (!u_dut.rate_in_force.pause
            && (rate_seen_q.pause || u_dut.rate_in_force.div != rate_seen_q.div)) begin
          rate_restart_cycle = cycle;
        end
        rate_seen_q = u_dut.rate_in_force;
      end

      // Shift stagger: group 0 opens a period, group 15 closes it
      if (|shift_en) begin
        last_shift_cycle = cycle;
        if (first_shift_cycle == 0) first_shift_cycle = cycle;
      end
      if (model_los && (&shift_en)) begin
        launch_edge();
      end else begin
        if (shift_en[0]) begin
          // A pause at the end of the flush lengthens the gap by its own length
          if (expect_flush && model_period == chain_len + 4 && !pause_hold && !window_paused &&
              !paused_since_end) begin
            check(cycle == last_period_end + 4, $sformatf("%0d idle cycles after the flush",
                                                          cycle - last_period_end - 1));
          end
          check_chain_in();
          if (in_period) fail("period started before the previous one closed");
          in_period    = 1'b1;
          period_start = int'(cycle);
          period_in    = chain_in;
          fired        = '0;
        end else if ((|shift_en) && in_period && chain_in !== period_in) begin
          fail($sformatf("chain inputs changed within a shift period at offset %0d",
                         int'(cycle) - period_start));
        end
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (shift_en[g]) begin
            if (!in_period) fail($sformatf("group %0d shifts outside a period", g));
            if (fired[g]) fail($sformatf("group %0d shifts twice in a period", g));
            fired[g]   = 1'b1;
            fire_at[g] = int'(cycle) - period_start;
            shifts[g]++;
            period_out[g*16 +: 16] = chain_out[g*16 +: 16];
          end
        end
        if (shift_en[NUM_GROUPS-1] && in_period) begin
          int unsigned d;
          d = fire_at[NUM_GROUPS-1] + 1;
          checks++;
          if (fired != '1) fail("period closed with groups missing");
          if (d > DIV_MAX || !div_ok[d]) begin
            fail($sformatf("period of divider %0d, allowed %b", d, div_ok));
          end
          for (int g = 0; g < NUM_GROUPS; g++) begin
            if (fire_at[g] != (g * d) / NUM_GROUPS) begin
              fail($sformatf("group %0d at offset %0d with divider %0d", g, fire_at[g], d));
            end
          end
          if (!period_divs.exists(int'(d))) period_divs[int'(d)] = 0;
          period_divs[int'(d)]++;
          periods++;
          in_period        = 1'b0;
          last_period_end  = cycle;
          period_first     = cycle + 1;
          if (expect_flush && model_period == chain_len + 4) period_first = cycle + 4;
          paused_since_end = 1'b0;
          // Every period after the first capture unloads, the flush never does
          if (loads_checked != 0) begin
            model_misr = misr_step(model_misr, compact(period_out));
          end
        end
      end

      // At-speed relation of LOS: full one cycle after the launch edge, half
      // two, scan enable low in between, and no pulse at any other time
      if (model_los) begin
        if (capture_full) begin
          check(cycle == last_launch_cycle + 1 && order != CAPTURE_HALF,
                $sformatf("full pulse %0d cycles after the launch edge", cycle - last_launch_cycle));
        end
        if (capture_half) begin
          check(cycle == last_launch_cycle + 2 && order != CAPTURE_FULL,
                $sformatf("half pulse %0d cycles after the launch edge", cycle - last_launch_cycle));
        end
        if (last_launch_cycle != 0 && cycle == last_launch_cycle + 1) begin
          check(!scan_en && (capture_full == (order != CAPTURE_HALF)),
                "first cycle after the launch edge");
        end
        if (last_launch_cycle != 0 && cycle == last_launch_cycle + 2) begin
          check(!scan_en && (capture_half == (order != CAPTURE_FULL)),
                "second cycle after the launch edge");
        end
      end
      if (!scan_en_q && scan_en) period_first = cycle;

      // Capture windows run from scan enable falling to its rise
      if (scan_en_q && !scan_en && clamp) begin
        in_window     = 1'b1;
        window_str    = "";
        window_paused = pause_hold;
        loads_done_for_window = 1'b0;
      end
      // Shifts of one load, checked at its first capture pulse. The first
      // load after a flush holds the flush too.
      if (in_window && (capture_full || capture_half) && !loads_done_for_window) begin
        loads_done_for_window = 1'b1;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          int unsigned want;
          want = (first_load && expect_flush) ? 2 * chain_len + 4 : chain_len;
          if (shifts[g] != want) begin
            fail($sformatf("group %0d shifted %0d times before capture, expected %0d",
                           g, shifts[g], want));
          end
          shifts[g] = 0;
        end
        loads_checked++;
        first_load     = 1'b0;
        model_load++;
        model_new_load = 1'b1;
      end
      if (in_window) begin
        if (pause_hold) window_paused = 1'b1;
        window_str = {window_str, capture_full ? "F" : capture_half ? "H" : "."};
        if (scan_en) begin
          // Drop the cycle in which scan enable rose
          string s;
          s = window_str.substr(0, window_str.len() - 2);
          window_this_exact = window_exact && !window_paused;
          if (model_los) begin
            check_los_window(s);
          end else begin
            check_window(s);
          end
          windows_seen++;
          in_window = 1'b0;
        end
      end
      scan_en_q <= scan_en;
    end
  end

  function automatic void settle_div(input int unsigned div);
    div_ok      = '0;
    div_ok[div] = 1'b1;
  endfunction

  function automatic void reset_checker(input bit flush, input int unsigned div);
    settle_div(div);
    pause_hold        = 1'b0;
    expect_flush      = flush;
    in_period         = 1'b0;
    periods           = 0;
    period_divs.delete();
    windows_seen      = 0;
    windows_held      = 0;
    model_misr        = '0;
    model_prpg        = 64'h0123_4567_89AB_CDEF;
    model_chain_in    = '0;
    model_new_load    = 1'b1;
    model_load        = 0;
    model_period      = 0;
    stim_checked      = 0;
    loads_checked     = 0;
    in_window         = 1'b0;
    first_load        = 1'b1;
    first_shift_cycle = 0;
    last_shift_cycle  = 0;
    period_first      = 0;
    last_launch_cycle = 0;
    launches          = 0;
    launch_restarts   = 0;
    rate_restart_cycle = 0;
    launch_at.delete();
    launch_len.delete();
    launch_divs.delete();
    foreach (shifts[g]) shifts[g] = 0;
  endfunction

  // ===========================================================================
  // Driver tasks
  // ===========================================================================

  int unsigned seq_next;
  logic [3:0]  tag;
  launch_e     sess_launch;
  logic [7:0]  epoch;

  task automatic eng_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic void send(input dn_kind_e kind, input logic [3:0] t,
                               input logic [63:0] payload);
    lhs_msg_t  m;
    rate_msg_t r;
    m.kind    = kind;
    m.tag     = t;
    m.payload = payload;
    down_q.push_back(m);
    if (kind == DN_SEED) begin
      tag_seed_sent[t]++;
    end
    r = rate_msg_t'(payload);
    if (kind == DN_SET_RATE && !r.rate.pause && r.epoch == stall_epoch) begin
      stall_resumed = 1'b1;
    end
  endfunction

  function automatic void send_config(input int unsigned len, input int unsigned patterns,
                                      input bit flush, input bit reseed,
                                      input int unsigned window_exp,
                                      input capture_order_e ord, input int unsigned db,
                                      input int unsigned da);
    desc_w0_t w0;
    desc_w1_t w1;
    desc_w3_t w3;
    w0               = '0;
    w0.magic         = DESC_MAGIC;
    w0.chain_len     = CHAIN_LEN_W'(len);
    w0.pattern_count = PATTERN_W'(patterns);
    w0.window_exp    = WINDOW_EXP_W'(window_exp);
    w0.flush         = flush;
    w0.reseed        = reseed;
    w0.mask_mode     = MASK_NONE;
    w1               = '0;
    w1.dead_before   = 3'(db);
    w1.dead_after    = 3'(da);
    // LOS runs of the LOC tests take FULL_HALF where these use HALF_FULL
    if (sess_launch == LAUNCH_LOS && ord == CAPTURE_HALF_FULL) ord = CAPTURE_FULL_HALF;
    w1.order         = ord;
    w3               = '0;
    w3.weight_seed   = 32'h1357_9BDF;
    send(DN_CONFIG, tag, w0);
    send(DN_CONFIG, tag, w1);
    send(DN_CONFIG, tag, 64'h0123_4567_89AB_CDEF);
    send(DN_CONFIG, tag, w3);
    send(DN_CONFIG, tag, 64'hFEDC_BA98_7654_3210);
    chain_len   = len;
    dead_before = db;
    dead_after  = da;
    order       = ord;
  endfunction

  // Number of signature windows for N patterns and window size 2^k
  function automatic int unsigned window_count(input int unsigned n, input int unsigned k);
    int unsigned w;
    w = n >> k;
    if ((n & ((1 << k) - 1)) != 0) w++;
    return w;
  endfunction

  function automatic int unsigned send_rate(input int unsigned div, input bit pause,
                                            input bit start, input logic [7:0] ep);
    rate_msg_t r;
    r            = '0;
    r.rate.div   = DIV_W'(div);
    r.rate.pause = pause;
    r.start      = start;
    r.epoch      = ep;
    r.seq        = SEQ_W'(seq_next);
    send(DN_SET_RATE, tag, r);
    seq_next++;
    return seq_next - 1;
  endfunction

  task automatic wait_rate_done(input int unsigned seq, input int unsigned bound);
    int unsigned n;
    n = 0;
    while (!rate_done_count.exists(int'(seq)) && n < bound) begin
      @(posedge cclk);
      n++;
    end
    check(rate_done_count.exists(int'(seq)), $sformatf("RATE_DONE for seq %0d", seq));
  endtask

  task automatic wait_iso(input iso_state_e st, input int unsigned bound);
    int unsigned n;
    bit          seen;
    n    = 0;
    seen = 1'b0;
    while (!seen && n < bound) begin
      foreach (iso_hist[i]) begin
        if (iso_hist[i].state == st) seen = 1'b1;
      end
      @(posedge cclk);
      n++;
    end
    check(seen, $sformatf("ISO_STATUS %s reported", st.name()));
  endtask

  task automatic wait_end(input int unsigned bound);
    int unsigned n;
    n = 0;
    while (done_count == 0 && aborted_count == 0 && n < bound) begin
      @(posedge cclk);
      n++;
    end
    check(done_count + aborted_count != 0, "session ended");
  endtask

  task automatic wait_link(input int unsigned bound);
    int unsigned n;
    n = 0;
    while (!(dn_up && up_up) && n < bound) begin
      @(posedge cclk);
      n++;
    end
    check(dn_up && up_up, "link up");
  endtask

  function automatic lhs_record_t record();
    lhs_record_t r;
    r = '0;
    if (result_beat.size() == RESULT_WORDS) begin
      r = {result_beat[3], result_beat[2], result_beat[1], result_beat[0]};
    end
    return r;
  endfunction

  // States reported between START and DONE of a complete session
  function automatic void check_iso_sequence();
    iso_state_e want[$];
    iso_state_e got[$];
    want = '{ISO_QUIESCE, ISO_CLAMP, ISO_READY, ISO_RESET, ISO_UNCLAMP, ISO_UNQUIESCE,
             ISO_ACK_WAIT, ISO_IDLE};
    foreach (iso_hist[i]) begin
      if (got.size() != 0 || iso_hist[i].state != ISO_IDLE) begin
        got.push_back(iso_hist[i].state);
      end
    end
    check(got.size() == want.size(), $sformatf("%0d ISO_STATUS reports in the session",
                                               got.size()));
    foreach (want[i]) begin
      if (i < got.size()) begin
        check(got[i] == want[i], $sformatf("ISO_STATUS %0d is %s, expected %s", i,
                                           got[i].name(), want[i].name()));
      end
    end
  endfunction

  function automatic void check_confirmations(input int unsigned first, input int unsigned last);
    for (int unsigned s = first; s <= last; s++) begin
      check(rate_done_count.exists(int'(s)) && rate_done_count[int'(s)] == 1,
            $sformatf("seq %0d confirmed exactly once", s));
    end
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  // Resets are low from time zero, because a simulator may give every clock a
  // rising edge at time zero. Test enable is high with them, so that the reset
  // synchronizers pass them straight through at that edge and the gated clock
  // runs. +reset_at_zero leaves test enable low, as a system testbench does.
  bit reset_at_zero;

  initial begin
    reset_at_zero = $test$plusargs("reset_at_zero");
    test_en       = !reset_at_zero;
    eng_rst_n     = 1'b0;
    por_n         = 1'b0;
    central_rst_n = 1'b0;
    trst_n        = 1'b0;
  end

  task automatic reset_all();
    down_q.delete();
    eng_cycles(8);
    test_en       <= 1'b0;
    eng_cycles(2);
    por_n         <= 1'b1;
    eng_rst_n     <= 1'b1;
    central_rst_n <= 1'b1;
    trst_n        <= 1'b1;
    wait_link(200);
  endtask

  // ===========================================================================
  // Session
  // ===========================================================================

  typedef struct {
    int unsigned    len;
    int unsigned    patterns;
    bit             flush;
    bit             reseed;
    int unsigned    window_exp;
    capture_order_e ord;
    int unsigned    db;
    int unsigned    da;
  } session_t;

  function automatic void load_session(input session_t s);
    int unsigned windows;
    send_config(s.len, s.patterns, s.flush, s.reseed, s.window_exp, s.ord, s.db, s.da);
    windows = window_count(s.patterns, s.window_exp);
    for (int unsigned i = 0; i < windows; i++) begin
      send(DN_EXPECTED, tag, 64'(i));
    end
    if (s.reseed) begin
      for (int unsigned i = 0; i < s.patterns; i++) begin
        send(DN_SEED, tag, seed_of(i));
      end
    end
  endfunction

  // START, wait for READY, start grant at divider 16
  task automatic start_session(input session_t s, input toggle_mode_e mode);
    int unsigned seq;
    start_msg_t  start;
    model_plain    = (mode == TOGGLE_PLAIN);
    model_reseed   = s.reseed;
    model_patterns = s.patterns;
    // The partition holds functional state from before the test
    foreach (chains[c]) chains[c] = MAX_LEN'($urandom());
    clear_model();
    reset_checker(s.flush, DIV_MAX);
    window_exact = 1'b1;
    window_tail_exact = !s.reseed;
    seq_next     = 0;
    epoch        = '0;
    model_los    = (sess_launch == LAUNCH_LOS);
    start        = '0;
    start.mode   = mode;
    start.kind   = KIND_LOGIC;
    start.launch = sess_launch;
    send(DN_START, tag, start);
    wait_iso(ISO_READY, 400);
    seq = send_rate(DIV_MAX, 1'b0, 1'b1, epoch);
    wait_rate_done(seq, 400);
  endtask

  function automatic void check_record(input session_t s, input int unsigned throttles,
                                       input bit stalls_expected);
    lhs_record_t r;
    r = record();
    check(order_errors == 0, "message order");
    check(done_count == 1, "one DONE");
    foreach (aborted_payload[i]) begin
      check(aborted_payload[i][4], "no ABORTED with effect");
    end
    check(loaded_count == 1, $sformatf("LOADED reported %0d times", loaded_count));
    check(result_beat.size() == RESULT_WORDS, "four RESULT words");
    check(r.part == PART_W'(PART), "record partition");
    check(r.tag == tag, "record tag");
    check(r.patterns == PATTERN_W'(s.patterns), $sformatf("patterns %0d", r.patterns));
    check(r.flush_run == s.flush, "flush run flag");
    check(s.flush || (!r.flush_pass && r.flush_chain == 8'd0), $sformatf(
          "flush pass %0d and chain %0d without a flush", r.flush_pass, r.flush_chain));
    check(r.throttles == 16'(throttles), $sformatf("throttles %0d, expected %0d",
                                                    r.throttles, throttles));
    check((r.stalls != 0) == stalls_expected, $sformatf("stalls %0d", r.stalls));
    check(r.status == (r.pass ? STATUS_PASS : STATUS_FAIL), "status follows pass");
    check(r.signature == model_misr, $sformatf("signature %h, model %h", r.signature,
                                               model_misr));
    // Cycles cover every shift from the first to the last, plus the start latency
    check(longint'(r.cycles) >= last_shift_cycle - first_shift_cycle + 1
          && longint'(r.cycles) <= last_shift_cycle - first_shift_cycle + 16,
          $sformatf("cycles %0d for a shift span of %0d", r.cycles,
                    last_shift_cycle - first_shift_cycle + 1));
    check(windows_seen == s.patterns, $sformatf("%0d capture windows", windows_seen));
    check(model_period == (s.flush ? s.len + 4 : 0) + (s.patterns + 1) * s.len,
          $sformatf("%0d shift periods", model_period));
    check(!model_plain || stim_checked == model_period, "chain inputs of every period checked");
    check(loads_checked == s.patterns, "every load checked");
    for (int g = 0; g < NUM_GROUPS; g++) begin
      check(shifts[g] == s.len, $sformatf("final unload of group %0d: %0d shifts", g,
                                          shifts[g]));
    end
    check(reset_fall_cycle > last_shift_cycle && clamp_fall_cycle == reset_fall_cycle + 4
          && req_fall_cycle == clamp_fall_cycle + 4, "release order after the test");
    check(!clamp && !quiesce_req && !part_reset, "partition returned");
    check_launches(s.patterns);
  endfunction

  // ===========================================================================
  // Debug segment read
  // ===========================================================================

  task automatic read_debug(output logic [DBG_W-1:0] value);
    @(negedge tck);
    dbg_req        <= '0;
    dbg_req.select <= 1'b1;
    dbg_req.capture <= 1'b1;
    @(negedge tck);
    dbg_req.capture <= 1'b0;
    dbg_req.shift   <= 1'b1;
    for (int i = 0; i < DBG_W; i++) begin
      value[i] = dbg_tdo;
      @(negedge tck);
    end
    dbg_req <= '0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Flush, patterns, raises to divider 4, debug read
  task automatic test_basic();
    session_t    s;
    int unsigned seq;
    logic [DBG_W-1:0] dbg;
    lhs_record_t r;
    s = '{len: 5, patterns: 6, flush: 1, reseed: 0, window_exp: 1,
          ord: CAPTURE_FULL_HALF, db: 2, da: 1};
    tag = 4'd5;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);

    // Raise one step at a time once the first pattern is loaded
    while (loaded_count == 0) @(posedge cclk);
    for (int i = 0; i < 2; i++) begin
      int unsigned d;
      d = (i == 0) ? 8 : 4;
      div_ok[d] = 1'b1;
      seq = send_rate(d, 1'b0, 1'b0, epoch);
      wait_rate_done(seq, 2000);
      settle_div(d);
      check(rate_done_msg[int'(seq)].rate.div == DIV_W'(d) && !rate_done_msg[int'(seq)].no_effect,
            "raise applied");
    end
    wait_end(200000);
    check_record(s, 0, 1'b0);
    check_iso_sequence();
    check_confirmations(0, 2);
    check(period_divs.exists(16) && period_divs.exists(4), "periods at dividers 16 and 4");
    r = record();
    check(r.flush_pass && r.flush_chain == 8'd0, "flush passes");

    // Debug segment after the session, once a fresh snapshot has crossed
    eng_cycles(200);
    read_debug(dbg);
    check(dbg[3:0] == 4'd0, $sformatf("debug engine state %0d", dbg[3:0]));
    check(dbg[7:4] == 4'(ISO_IDLE), "debug partition state");
    check(dbg[8] == 1'b0, "debug live flag");
    check(dbg[14] == model_los, "debug launch kind");
    check(dbg[16 +: PATTERN_W] == PATTERN_W'(s.patterns), "debug pattern counter");
    check(dbg[48 +: PRPG_W] == model_prpg, $sformatf("debug PRPG %h, model %h",
                                                      dbg[48 +: PRPG_W], model_prpg));
    check(dbg[112 +: 64] == r.signature, "debug signature");

    // TAP reset alone, then a read in the first TCK cycle after it
    @(negedge tck);
    trst_n <= 1'b0;
    repeat (3) @(negedge tck);
    trst_n <= 1'b1;
    read_debug(dbg);
    check(dbg == '0, "segment cleared by the TAP reset");
    repeat (16) @(negedge tck);
    read_debug(dbg);
    check(dbg[16 +: PATTERN_W] == PATTERN_W'(s.patterns) && dbg[112 +: 64] == r.signature,
          "snapshot after the TAP reset");

    // Second session: a seed missing at divider 16
    test_basic_stall();
  endtask

  // The third pattern boundary waits for its seed until the engine pauses
  // itself. The session stays at divider 16, so the stall time has already
  // reached the divider of the pause when the pause is being taken, and only
  // the pause request itself stops a second self-pause in that cycle.
  task automatic test_basic_stall();
    session_t    s;
    int unsigned seq;
    int unsigned n;
    int unsigned held_periods;
    s = '{len: 3, patterns: 5, flush: 0, reseed: 1, window_exp: 1,
          ord: CAPTURE_FULL, db: 0, da: 1};
    tag = 4'd6;
    send_config(s.len, s.patterns, s.flush, s.reseed, s.window_exp, s.ord, s.db, s.da);
    for (int unsigned i = 0; i < window_count(s.patterns, s.window_exp); i++) begin
      send(DN_EXPECTED, tag, 64'(i));
    end
    for (int unsigned i = 0; i < 2; i++) begin
      send(DN_SEED, tag, seed_of(i));
    end
    start_session(s, TOGGLE_PLAIN);

    n = 0;
    while (stall_count == 0 && n < 20000) begin
      @(posedge cclk);
      n++;
    end
    check(stall_count == 1 && stall_epoch == 8'd1, "UP_STALL with epoch 1");
    check(loads_checked == 2, $sformatf("stall after %0d loads, expected 2", loads_checked));
    pause_hold = 1'b1;
    eng_cycles(120);
    check(stall_count == 1 && stall_epoch == 8'd1,
          $sformatf("%0d UP_STALL messages for one stall, last epoch %0d", stall_count,
                    stall_epoch));

    held_periods = periods;
    for (int unsigned i = 2; i < s.patterns; i++) begin
      send(DN_SEED, tag, seed_of(i));
    end
    eng_cycles(60);
    check(periods == held_periods, "seeds alone do not resume the engine");
    epoch      = stall_epoch;
    pause_hold = 1'b0;
    seq = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    check(!rate_done_msg[int'(seq)].no_effect, "resume with epoch 1 applied");
    wait_end(200000);
    check_record(s, 0, 1'b1);
    check(record().stalls == 16'd1, $sformatf("stalls %0d, expected 1", record().stalls));
    check(stall_count == 1, $sformatf("%0d UP_STALL messages in the session", stall_count));
    check_confirmations(0, seq_next - 1);
    check_iso_sequence();
  endtask

  // Pauses, throttles and raises at random shift cycles
  task automatic test_rates();
    session_t    s;
    int unsigned seq;
    int unsigned throttles;
    int unsigned cur_div;
    int unsigned d;
    s = '{len: 9, patterns: 10, flush: 0, reseed: 0, window_exp: 0,
          ord: CAPTURE_HALF_FULL, db: 1, da: 2};
    tag = 4'd9;
    load_session(s);
    start_session(s, TOGGLE_QUART);
    window_exact = 1'b0;
    throttles = 0;
    cur_div   = DIV_MAX;
    // Rate changes stop once the final unload runs, so each one is taken
    // before the record counters close
    while (windows_seen < s.patterns) begin
      eng_cycles($urandom_range(3, 90));
      if (windows_seen >= s.patterns) break;
      unique case ($urandom_range(0, 4))
        0: begin
          // Pause, hold, resume at divider 16
          seq = send_rate(cur_div, 1'b1, 1'b0, epoch);
          wait_rate_done(seq, 2000);
          if (!rate_done_msg[int'(seq)].no_effect) begin
            throttles++;
            pause_hold = 1'b1;
            eng_cycles($urandom_range(1, 60));
            pause_hold = 1'b0;
            div_ok[DIV_MAX] = 1'b1;
            seq = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
            wait_rate_done(seq, 2000);
            cur_div = DIV_MAX;
            settle_div(DIV_MAX);
          end
        end
        1: begin
          // Stale epoch: confirmed with no effect
          seq = send_rate(4, 1'b0, 1'b0, epoch + 8'd3);
          wait_rate_done(seq, 2000);
          check(rate_done_msg[int'(seq)].no_effect, "stale epoch has no effect");
        end
        2: begin
          // Several raises in flight at once: each confirmed once, the last one wins
          int unsigned burst;
          int unsigned last_seq;
          burst = $urandom_range(2, 4);
          d     = cur_div;
          for (int unsigned b = 0; b < burst; b++) begin
            d        = $urandom_range(DIV_MIN, d);
            div_ok[d] = 1'b1;
            last_seq = send_rate(d, 1'b0, 1'b0, epoch);
          end
          wait_rate_done(last_seq, 2000);
          if (!rate_done_msg[int'(last_seq)].no_effect) begin
            check(rate_done_msg[int'(last_seq)].rate.div == DIV_W'(d),
                  "last rate of a burst in force");
            cur_div = d;
          end
          settle_div(d);
        end
        default: begin
          d = $urandom_range(DIV_MIN, DIV_MAX);
          div_ok[d] = 1'b1;
          seq = send_rate(d, 1'b0, 1'b0, epoch);
          wait_rate_done(seq, 2000);
          if (!rate_done_msg[int'(seq)].no_effect) begin
            if (d > cur_div) throttles++;
            cur_div = d;
          end
          settle_div(d);
        end
      endcase
    end
    wait_end(400000);
    check_record(s, throttles, 1'b0);
    check_confirmations(0, seq_next - 1);
    check(!model_los || launch_restarts > 0,
          $sformatf("%0d launch periods restarted by a rate", launch_restarts));
  endtask

  // Pauses landing anywhere in short capture windows
  task automatic test_pause_capture();
    session_t    s;
    int unsigned seq;
    int unsigned throttles;
    s = '{len: 1, patterns: 300, flush: 0, reseed: 0, window_exp: 4,
          ord: CAPTURE_HALF_FULL, db: 0, da: 0};
    tag = 4'd10;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    window_exact = 1'b0;
    div_ok[4] = 1'b1;
    seq = send_rate(4, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    settle_div(4);
    throttles = 0;
    // The pause is sent a sweeping number of cycles after each resume, so it
    // lands on every step of the pattern in turn
    for (int unsigned k = 0; windows_seen + 4 < s.patterns; k++) begin
      eng_cycles(1 + (k * 7) % 37);
      if (windows_seen + 4 >= s.patterns) break;
      seq = send_rate(4, 1'b1, 1'b0, epoch);
      wait_rate_done(seq, 2000);
      check(!rate_done_msg[int'(seq)].no_effect, "pause applied");
      throttles++;
      pause_hold = 1'b1;
      eng_cycles($urandom_range(1, 30));
      pause_hold = 1'b0;
      seq = send_rate(4, 1'b0, 1'b0, epoch);
      wait_rate_done(seq, 2000);
    end
    wait_end(400000);
    check_record(s, throttles, 1'b0);
    check_confirmations(0, seq_next - 1);
    check(windows_held > 0, $sformatf("%0d windows held by a pause", windows_held));
    check(!model_los || launch_restarts > 0,
          $sformatf("%0d launch periods restarted by a pause", launch_restarts));
  endtask

  // Capture orders and dead cycles
  task automatic test_orders();
    capture_order_e orders[4];
    orders = '{CAPTURE_FULL, CAPTURE_HALF, CAPTURE_FULL_HALF, CAPTURE_HALF_FULL};
    foreach (orders[i]) begin
      session_t    s;
      int unsigned seq;
      s = '{len: 2 + i, patterns: 3, flush: i[0], reseed: 0, window_exp: 2,
            ord: orders[i], db: 7 * (i % 2), da: 7 - 2 * i};
      tag = 4'(i + 1);
      load_session(s);
      start_session(s, TOGGLE_PLAIN);
      div_ok[4] = 1'b1;
      seq = send_rate(4, 1'b0, 1'b0, epoch);
      wait_rate_done(seq, 2000);
      settle_div(4);
      wait_end(100000);
      check_record(s, 0, 1'b0);
      check_iso_sequence();
    end
  endtask

  // Software abort mid-shift, abort while idle, release
  task automatic test_abort();
    session_t    s;
    int unsigned n;
    s = '{len: 12, patterns: 50, flush: 1, reseed: 0, window_exp: 3,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag = 4'd7;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    eng_cycles($urandom_range(100, 3000));
    // Odd seeds abort with a second START, which is an invalid state
    if (seed % 2 == 1) begin
      send(DN_START, tag, 64'(TOGGLE_PLAIN));
    end else begin
      send(DN_ABORT, tag, '0);
    end
    n = 0;
    while (aborted_count == 0 && n < 1000) begin
      @(posedge cclk);
      n++;
    end
    check(aborted_count == 1, "one ABORTED");
    eng_cycles(60);
    check(aborted_payload[0][3:0] == ((seed % 2 == 1) ? 4'(STATUS_INVALID_STATE)
                                                      : 4'(STATUS_SOFTWARE_ABORT))
          && !aborted_payload[0][4], "ABORTED status");
    check(clamp && part_reset && quiesce_req, "partition held after abort");
    check(!scan_en && shift_en == '0, "enables low after abort");
    check(iso_hist[iso_hist.size() - 1].held, "held state reported");
    check(done_count == 0, "no DONE after abort");

    // Abort with nothing live
    send(DN_ABORT, tag, '0);
    eng_cycles(200);
    check(aborted_count == 2 && aborted_payload[1][4], "idle abort has no effect");
    check(clamp && part_reset, "still held");

    // Release removes reset, clamp and request in that order
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    eng_cycles(20);
    check(!clamp && !part_reset && !quiesce_req, "released");
    check(clamp_fall_cycle == reset_fall_cycle + 4 && req_fall_cycle == clamp_fall_cycle + 4,
          "release order");
  endtask

  // An ABORT after the final compare has no effect; the session still ends with DONE
  task automatic test_abort_late();
    session_t    s;
    int unsigned seq;
    s = '{len: 4, patterns: 3, flush: 0, reseed: 0, window_exp: 0,
          ord: CAPTURE_FULL, db: 1, da: 1};
    // A START without its configuration leaves the partition alone
    tag = 4'd15;
    clear_model();
    send(DN_START, tag, 64'(TOGGLE_PLAIN));
    wait_end(2000);
    eng_cycles(100);
    check(aborted_count == 1 && aborted_payload[0][3:0] == 4'(STATUS_INVALID_STATE)
          && aborted_payload[0][4] && aborted_tag[0] == tag, "START without configuration");
    check(!quiesce_req && !clamp && !part_reset, "partition untouched");

    tag = 4'd12;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_iso(ISO_RESET, 20000);
    send(DN_ABORT, tag, '0);
    wait_end(20000);
    eng_cycles(400);
    check(done_count == 1, "DONE after a late abort");
    check(aborted_count == 1 && aborted_payload[0][4], "late abort answered with no effect");
    check(aborted_after_done, "the no-effect answer follows DONE");
    check_record(s, 0, 1'b0);
    check_iso_sequence();

    // Rate changes after the session are confirmed with no effect
    seq = send_rate(8, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    check(rate_done_msg[int'(seq)].no_effect, "rate change after DONE has no effect");
    check(!clamp && !part_reset && !quiesce_req, "partition returned");
  endtask

  // A SEED word lands k cycles after an ABORT, so the seed read can start on
  // any of the last datapath edges before the clock gate shuts. The next
  // session, under a fresh tag, is sent configuration words only.
  task automatic test_credit_gate();
    logic        [3:0] fresh;
    desc_w0_t          w0;
    int unsigned       stray;
    int unsigned       excess;
    stray  = 0;
    excess = 0;
    for (int unsigned k = 0; k < 48; k++) begin
      tag   = 4'((2 * k) % 16);
      fresh = 4'((2 * k + 1) % 16);
      tag_seed_cred[tag]   = 0;
      tag_seed_sent[tag]   = 0;
      tag_seed_cred[fresh] = 0;
      tag_seed_sent[fresh] = 0;

      // Reseeded session aborted at READY, one SEED word behind the ABORT
      send_config(8, 600, 1'b0, 1'b1, 3, CAPTURE_FULL, 0, 0);
      aborted_count = 0;
      iso_hist.delete();
      send(DN_START, tag, 64'(TOGGLE_PLAIN));
      wait_iso(ISO_READY, 400);
      eng_cycles(20);
      send(DN_ABORT, tag, '0);
      repeat (k / 4) @(posedge cclk);
      repeat (k % 4) @(posedge clk);
      send(DN_SEED, tag, seed_of(0));
      wait_end(1000);
      eng_cycles(40);
      send(DN_RELEASE, tag, '0);
      wait_iso(ISO_IDLE, 400);
      eng_cycles(20);

      // First configuration word of the next session
      w0               = '0;
      w0.magic         = DESC_MAGIC;
      w0.chain_len     = CHAIN_LEN_W'(8);
      w0.pattern_count = PATTERN_W'(600);
      w0.reseed        = 1'b1;
      send(DN_CONFIG, fresh, w0);
      eng_cycles(60);

      if (tag_seed_cred[fresh] != 0) begin
        stray++;
        $display("k=%0d: %0d seed credits under tag %0d, which was sent no SEED word", k,
                 tag_seed_cred[fresh], fresh);
      end
      if (tag_seed_cred[tag] > tag_seed_sent[tag]) begin
        excess++;
        $display("k=%0d: %0d seed credits under tag %0d for %0d SEED words", k,
                 tag_seed_cred[tag], tag, tag_seed_sent[tag]);
      end

      // Drop the partial configuration
      send(DN_ABORT, fresh, '0);
      eng_cycles(100);
      aborted_count = 0;
    end

    // A configured session with seeds in its ring is aborted before START,
    // and the next configuration follows the ABORT at once
    for (int unsigned k = 0; k < 24; k++) begin
      tag   = 4'((2 * k) % 16);
      fresh = 4'((2 * k + 1) % 16);
      tag_seed_cred[tag]   = 0;
      tag_seed_sent[tag]   = 0;
      tag_seed_cred[fresh] = 0;
      tag_seed_sent[fresh] = 0;

      send_config(8, 600, 1'b0, 1'b1, 3, CAPTURE_FULL, 0, 0);
      for (int unsigned n = 0; n < 1 + k % 4; n++) begin
        send(DN_SEED, tag, seed_of(n));
      end
      repeat (k / 4) @(posedge cclk);
      repeat (k % 4) @(posedge clk);
      send(DN_ABORT, tag, '0);
      w0               = '0;
      w0.magic         = DESC_MAGIC;
      w0.chain_len     = CHAIN_LEN_W'(8);
      w0.pattern_count = PATTERN_W'(600);
      w0.reseed        = 1'b1;
      send(DN_CONFIG, fresh, w0);
      eng_cycles(200);

      if (tag_seed_cred[fresh] != 0) begin
        stray++;
        $display("abort before START, k=%0d: %0d seed credits under tag %0d", k,
                 tag_seed_cred[fresh], fresh);
      end
      if (tag_seed_cred[tag] > tag_seed_sent[tag]) begin
        excess++;
        $display("abort before START, k=%0d: %0d seed credits under tag %0d for %0d SEED words",
                 k, tag_seed_cred[tag], tag, tag_seed_sent[tag]);
      end

      send(DN_ABORT, fresh, '0);
      eng_cycles(100);
      aborted_count = 0;
    end

    check(stray == 0, "no seed credit under a tag that was sent no SEED word");
    check(excess == 0, "seed credits of a session never exceed its SEED words");
    check(!clamp && !part_reset && !quiesce_req, "partition returned");
  endtask

  // Quiesce acknowledge never comes; a late one is ignored
  task automatic test_timeout();
    session_t s;
    int unsigned n;
    s = '{len: 4, patterns: 2, flush: 0, reseed: 0, window_exp: 0,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag = 4'd11;
    load_session(s);
    clear_model();
    ack_never = 1'b1;
    send(DN_START, tag, 64'(TOGGLE_PLAIN));
    n = 0;
    while (aborted_count == 0 && n < 50000) begin
      @(posedge cclk);
      n++;
    end
    check(aborted_count == 1 && aborted_payload[0][3:0] == 4'(STATUS_QUIESCE_TIMEOUT),
          "timeout abort");
    check(iso_hist[iso_hist.size() - 1].timeout && iso_hist[iso_hist.size() - 1].held,
          "timeout reported");
    ack_never = 1'b0;
    eng_cycles(100);
    check(quiesce_ack && clamp && part_reset && !scan_en, "late acknowledge ignored");
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    check(!quiesce_ack && !clamp, "released after the acknowledge fell");
  endtask

  // Missing seeds stall the engine; a long stall pauses it with a new epoch
  task automatic test_stall();
    session_t    s;
    int unsigned seq;
    int unsigned n;
    s = '{len: 6, patterns: 8, flush: 0, reseed: 1, window_exp: 1,
          ord: CAPTURE_FULL, db: 1, da: 1};
    tag = 4'd13;
    send_config(s.len, s.patterns, s.flush, s.reseed, s.window_exp, s.ord, s.db, s.da);
    for (int unsigned i = 0; i < window_count(s.patterns, s.window_exp); i++) begin
      send(DN_EXPECTED, tag, 64'(i));
    end
    for (int unsigned i = 0; i < 3; i++) begin
      send(DN_SEED, tag, seed_of(i));
    end
    start_session(s, TOGGLE_PLAIN);
    n = 0;
    while (stall_count == 0 && n < 20000) begin
      @(posedge cclk);
      n++;
    end
    check(stall_count == 1 && stall_epoch == 8'd1, "UP_STALL with epoch 1");
    // The stall starts two cycles after the window; the pause follows d + 2
    // cycles later and crosses the link in at most eight engine cycles.
    check(stall_cycle >= last_capture_cycle + s.da + 2 + DIV_MAX + 2
          && stall_cycle <= last_capture_cycle + s.da + 2 + DIV_MAX + 2 + 12,
          $sformatf("UP_STALL %0d cycles after the last capture pulse",
                    stall_cycle - last_capture_cycle));
    pause_hold = 1'b1;
    eng_cycles(100);

    // A rate change of the old epoch has no effect
    seq = send_rate(4, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    check(rate_done_msg[int'(seq)].no_effect, "old epoch ignored after the stall");

    // Seeds, then the resume grant at divider 16 with the new epoch
    for (int unsigned i = 3; i < s.patterns; i++) begin
      send(DN_SEED, tag, seed_of(i));
    end
    epoch      = stall_epoch;
    pause_hold = 1'b0;
    settle_div(DIV_MAX);
    div_ok[DIV_MAX] = 1'b1;
    seq = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    check(!rate_done_msg[int'(seq)].no_effect, "resume grant applied");
    wait_end(200000);
    check_record(s, 0, 1'b1);
    check_confirmations(0, seq_next - 1);
  endtask

  // Expected signatures held back until the signature buffer fills
  task automatic test_stall_window();
    session_t    s;
    int unsigned seq;
    int unsigned n;
    s = '{len: 2, patterns: 40, flush: 0, reseed: 0, window_exp: 0,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag = 4'd14;
    send_config(s.len, s.patterns, s.flush, s.reseed, s.window_exp, s.ord, s.db, s.da);
    start_session(s, TOGGLE_PLAIN);
    n = 0;
    while (stall_count == 0 && n < 40000) begin
      @(posedge cclk);
      n++;
    end
    check(stall_count == 1 && stall_epoch == 8'd1, "UP_STALL on a full signature buffer");
    check(windows_seen >= SIG_DEPTH, $sformatf("%0d windows before the stall", windows_seen));
    pause_hold = 1'b1;
    eng_cycles(50);
    for (int unsigned i = 0; i < s.patterns; i++) begin
      send(DN_EXPECTED, tag, 64'(i));
    end
    epoch      = stall_epoch;
    pause_hold = 1'b0;
    seq = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    wait_end(200000);
    check_record(s, 0, 1'b1);
    check(exp_cred_sum == s.patterns, $sformatf("%0d expected credits", exp_cred_sum));
  endtask

  // A raise taken during a stall lowers the divider below the time already
  // stalled: the engine pauses at once and returns only at divider 16
  task automatic test_stall_raise();
    session_t        s;
    int unsigned     seq;
    int unsigned     raise_seq;
    int unsigned     n;
    longint unsigned raise_cycle;
    longint unsigned done_cycle;
    s = '{len: 6, patterns: 8, flush: 0, reseed: 1, window_exp: 1,
          ord: CAPTURE_FULL, db: 1, da: 1};
    tag = 4'd12;
    send_config(s.len, s.patterns, s.flush, s.reseed, s.window_exp, s.ord, s.db, s.da);
    for (int unsigned i = 0; i < window_count(s.patterns, s.window_exp); i++) begin
      send(DN_EXPECTED, tag, 64'(i));
    end
    for (int unsigned i = 0; i < 3; i++) begin
      send(DN_SEED, tag, seed_of(i));
    end
    start_session(s, TOGGLE_PLAIN);

    // The stall starts after the third window; the raise to divider 4 lands
    // a few cycles into it, before the d + 2 cycles of divider 16 are over
    while (loads_checked < 3) @(posedge clk);
    eng_cycles(8);
    div_ok[4]   = 1'b1;
    raise_cycle = cycle;
    raise_seq   = send_rate(4, 1'b0, 1'b0, epoch);
    n = 0;
    while (stall_count == 0 && n < 20000) begin
      @(posedge cclk);
      n++;
    end
    check(stall_count == 1 && stall_epoch == 8'd1, "UP_STALL with epoch 1 after a raise in the stall");
    check(stall_cycle <= raise_cycle + DIV_MAX + 2,
          $sformatf("UP_STALL %0d cycles after the raise was sent", stall_cycle - raise_cycle));
    wait_rate_done(raise_seq, 2000);
    pause_hold = 1'b1;
    settle_div(DIV_MAX);
    eng_cycles(100);

    // A resume grant that finds the seed still missing: the same stall goes
    // on, so the engine pauses again at once and does not count it again
    epoch = stall_epoch;
    seq   = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    check(!rate_done_msg[int'(seq)].no_effect, "resume grant without seeds applied");
    done_cycle = cycle;
    n = 0;
    while (stall_count < 2 && n < 2000) begin
      @(posedge cclk);
      n++;
    end
    check(stall_count == 2 && stall_epoch == 8'd2, "UP_STALL with epoch 2 after a resume without seeds");
    check(stall_cycle <= done_cycle + 8,
          $sformatf("second UP_STALL %0d cycles after the resume was confirmed", stall_cycle - done_cycle));
    eng_cycles(100);

    // Seeds, then the resume grant at divider 16 with the new epoch
    for (int unsigned i = 3; i < s.patterns; i++) begin
      send(DN_SEED, tag, seed_of(i));
    end
    epoch      = stall_epoch;
    pause_hold = 1'b0;
    seq = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    check(!rate_done_msg[int'(seq)].no_effect, "resume grant applied");
    wait_end(200000);
    check_record(s, 0, 1'b1);
    check(record().stalls == 16'd1, $sformatf("stalls %0d, expected 1", record().stalls));
    check_confirmations(0, seq_next - 1);
    check(period_divs.exists(DIV_MAX) && !period_divs.exists(4), "no period at divider 4");
  endtask

  // A LOS START for a HALF_FULL configuration is refused with no effect and
  // leaves the partition alone. The answer ends the configuration as for any
  // refused START, so it is sent again and then runs as LOC.
  task automatic test_los_refuse();
    session_t         s;
    start_msg_t       start;
    logic [DBG_W-1:0] dbg;
    int unsigned      n;
    bit               touched;
    s = '{len: 4, patterns: 3, flush: 0, reseed: 0, window_exp: 1,
          ord: CAPTURE_HALF_FULL, db: 1, da: 1};
    tag         = 4'd7;
    sess_launch = LAUNCH_LOC;
    load_session(s);
    clear_model();
    start        = '0;
    start.mode   = TOGGLE_PLAIN;
    start.kind   = KIND_LOGIC;
    start.launch = LAUNCH_LOS;
    send(DN_START, tag, start);
    touched = 1'b0;
    n       = 0;
    while (n < 600) begin
      @(posedge clk);
      if (quiesce_req || clamp || part_reset || scan_en) touched = 1'b1;
      n++;
    end
    check(aborted_count == 1, $sformatf("%0d ABORTED for the LOS START", aborted_count));
    if (aborted_count != 0) begin
      check(status_e'(aborted_payload[0][3:0]) == STATUS_INVALID_STATE && aborted_payload[0][4]
            && aborted_tag[0] == tag, "ABORTED with INVALID_STATE and no effect");
    end
    check(!touched && iso_hist.size() == 0, "partition untouched by the refused START");
    check(done_count == 0 && loaded_count == 0, "no session ran");
    eng_cycles(200);
    read_debug(dbg);
    check(dbg[14] == 1'b0 && dbg[8] == 1'b0, "debug launch kind after the refused START");

    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(100000);
    check_record(s, 0, 1'b0);
    check_iso_sequence();
  endtask

  // Divider 4, FULL_HALF, a window every pattern, expected signatures held
  // back until the buffer is full and seeds held back after that. Every
  // stall waits after the window, so each capture stays at speed.
  task automatic test_los_stall();
    session_t    s;
    int unsigned seq;
    int unsigned n;
    int unsigned seeds_first;
    s = '{len: 3, patterns: 44, flush: 0, reseed: 1, window_exp: 0,
          ord: CAPTURE_FULL_HALF, db: 0, da: 0};
    seeds_first = 38;
    tag = 4'd8;
    send_config(s.len, s.patterns, s.flush, s.reseed, s.window_exp, s.ord, s.db, s.da);
    for (int unsigned i = 0; i < seeds_first; i++) begin
      send(DN_SEED, tag, seed_of(i));
    end
    start_session(s, TOGGLE_PLAIN);
    div_ok[4] = 1'b1;
    seq = send_rate(4, 1'b0, 1'b0, epoch);
    wait_rate_done(seq, 2000);
    settle_div(4);

    for (int unsigned k = 1; k <= 2; k++) begin
      n = 0;
      while (stall_count < k && done_count == 0 && n < 40000) begin
        @(posedge cclk);
        n++;
      end
      check(stall_count == k, $sformatf("stall %0d reported", k));
      // The window ends with the half pulse; the boundary follows two
      // cycles later and the pause d + 2 cycles after that
      check(stall_cycle >= last_capture_cycle + s.da + 2 + 4 + 2
            && stall_cycle <= last_capture_cycle + s.da + 2 + 4 + 2 + 12,
            $sformatf("UP_STALL %0d cycles after the last capture pulse",
                      stall_cycle - last_capture_cycle));
      if (k == 1) begin
        check(windows_seen == SIG_DEPTH, $sformatf("%0d windows before the buffer stall",
                                                   windows_seen));
      end else begin
        check(loads_checked == seeds_first, $sformatf("%0d loads before the seed stall",
                                                      loads_checked));
      end
      pause_hold = 1'b1;
      eng_cycles(40);
      if (k == 1) begin
        for (int unsigned i = 0; i < s.patterns; i++) begin
          send(DN_EXPECTED, tag, 64'(i));
        end
      end else begin
        for (int unsigned i = seeds_first; i < s.patterns; i++) begin
          send(DN_SEED, tag, seed_of(i));
        end
      end
      epoch      = stall_epoch;
      pause_hold = 1'b0;
      settle_div(DIV_MAX);
      seq = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
      wait_rate_done(seq, 2000);
      div_ok[4] = 1'b1;
      seq = send_rate(4, 1'b0, 1'b0, epoch);
      wait_rate_done(seq, 2000);
      settle_div(4);
    end
    wait_end(200000);
    check_record(s, 0, 1'b1);
    check(stall_count == 2, $sformatf("%0d UP_STALL messages", stall_count));
    check_confirmations(0, seq_next - 1);
  endtask

  // Engine reset mid-shift: partition stays held; a new session then runs
  task automatic test_engine_reset();
    session_t    s;
    int unsigned n;
    s = '{len: 8, patterns: 40, flush: 0, reseed: 0, window_exp: 2,
          ord: CAPTURE_HALF, db: 2, da: 2};
    tag = 4'd2;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    eng_cycles($urandom_range(200, 2000));
    clear_model();
    eng_rst_n <= 1'b0;
    eng_cycles(2);
    check(!scan_en && shift_en == '0 && !capture_full && !capture_half, "enables fall at once");
    eng_cycles(40);
    check(clamp && part_reset && quiesce_req, "held during the engine reset");
    eng_rst_n <= 1'b1;
    wait_link(400);
    n = 0;
    while (iso_hist.size() == 0 && n < 400) begin
      @(posedge cclk);
      n++;
    end
    check(iso_hist.size() != 0 && iso_hist[0].held && iso_hist[0].engine_reset,
          "held state reported after the engine reset");
    check(clamp && part_reset, "still held after the engine reset");
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);

    // First session after the reset
    s = '{len: 3, patterns: 2, flush: 1, reseed: 0, window_exp: 0,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag = 4'd3;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(100000);
    check_record(s, 0, 1'b0);
  endtask

  // Central reset: a live session aborts, an idle engine leaves its partition alone
  task automatic test_central_reset();
    session_t    s;
    int unsigned n;
    s = '{len: 8, patterns: 40, flush: 0, reseed: 0, window_exp: 2,
          ord: CAPTURE_FULL, db: 1, da: 0};
    tag = 4'd4;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    eng_cycles($urandom_range(200, 2000));
    central_rst_n <= 1'b0;
    down_q.delete();
    eng_cycles(40);
    clear_model();
    central_rst_n <= 1'b1;
    // The engine sees the link go down after the link's own detection time
    n = 0;
    while (!(clamp && part_reset) && n < 4000) begin
      eng_cycles(1);
      n++;
    end
    check(clamp && part_reset && !scan_en && shift_en == '0, "live session held on central reset");
    wait_link(4000);
    n = 0;
    while (iso_hist.size() == 0 && n < 400) begin
      @(posedge cclk);
      n++;
    end
    check(iso_hist.size() != 0 && iso_hist[0].held, "held state reported after link up");
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);

    // Idle engine
    clear_model();
    central_rst_n <= 1'b0;
    eng_cycles(40);
    central_rst_n <= 1'b1;
    eng_cycles(1000);
    check(!clamp && !part_reset && !quiesce_req, "idle partition untouched");
    wait_link(4000);
    n = 0;
    while (iso_hist.size() == 0 && n < 400) begin
      @(posedge cclk);
      n++;
    end
    check(iso_hist.size() != 0 && iso_hist[0].state == ISO_IDLE && !iso_hist[0].held,
          "idle state reported after link up");
  endtask

  // Partition power-on reset before READY (+phase=quiesce, clamp or start): the
  // session is aborted with INVALID_STATE and the partition held once the
  // reset ends, although IDLE, QUIESCE and CLAMP are normal during the wait
  task automatic test_por_iso();
    session_t    s;
    string       phase;
    int unsigned n;
    int unsigned seq;
    if (!$value$plusargs("phase=%s", phase)) begin
      phase = "quiesce";
    end
    s = '{len: 6, patterns: 12, flush: 0, reseed: 0, window_exp: 1,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag = 4'd5;
    load_session(s);
    clear_model();
    reset_checker(1'b0, DIV_MAX);
    epoch    = '0;
    seq_next = 0;
    unique case (phase)
      "quiesce": begin
        // No acknowledge, so the sequencer stays in QUIESCE
        ack_never = 1'b1;
        send(DN_START, tag, 64'(TOGGLE_PLAIN));
        seq = send_rate(DIV_MAX, 1'b0, 1'b1, epoch);
        n   = 0;
        while (!quiesce_req && n < 2000) begin
          eng_cycles(1);
          n++;
        end
        check(quiesce_req && !clamp, "quiesce requested");
        eng_cycles($urandom_range(1, 40));
        check(quiesce_req && !clamp, "still in QUIESCE");
      end
      "clamp": begin
        ack_delay = 2;
        send(DN_START, tag, 64'(TOGGLE_PLAIN));
        seq = send_rate(DIV_MAX, 1'b0, 1'b1, epoch);
        n   = 0;
        while (!clamp && n < 2000) begin
          eng_cycles(1);
          n++;
        end
        check(clamp, "clamp raised");
        // CLAMP lasts four cycles, so this lands before READY
        eng_cycles($urandom_range(0, 2));
        check(!scan_en, "no scan enable yet");
      end
      default: begin
        // START arrives while the power-on reset is asserted
        por_n <= 1'b0;
        eng_cycles(4);
        send(DN_START, tag, 64'(TOGGLE_PLAIN));
        seq = send_rate(DIV_MAX, 1'b0, 1'b1, epoch);
        eng_cycles(200);
        check(!quiesce_req && !clamp && !part_reset, "sequencer idle in power-on reset");
      end
    endcase
    por_n <= 1'b0;
    eng_cycles($urandom_range(1, 8));
    #0.1;
    check(!clamp && !part_reset && !quiesce_req, "sequencing outputs low in power-on reset");
    check(!scan_en && shift_en == '0 && !capture_full && !capture_half, "enables low");
    ack_never = 1'b0;
    por_n <= 1'b1;
    n = 0;
    while (aborted_count == 0 && done_count == 0 && n < 4000) begin
      @(posedge cclk);
      n++;
    end
    check(aborted_count == 1 && aborted_payload[0][3:0] == 4'(STATUS_INVALID_STATE)
          && !aborted_payload[0][4] && aborted_tag[0] == tag, "abort with INVALID_STATE");
    eng_cycles(100);
    check(done_count == 0 && result_beat.size() == 0, "no result after the abort");
    check(clamp && part_reset && quiesce_req, "held after the power-on reset");
    check(!scan_en && shift_en == '0, "no scan after the power-on reset");
    check(iso_hist.size() != 0 && iso_hist[iso_hist.size() - 1].held
          && iso_hist[iso_hist.size() - 1].state == ISO_HELD, "held state reported");
    check(rate_done_count.exists(int'(seq)) && rate_done_count[int'(seq)] == 1,
          "start grant confirmed once");

    // Release, then a full session on the same partition
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    eng_cycles(20);
    check(!clamp && !part_reset && !quiesce_req, "released");
    ack_delay = 3;
    s = '{len: 4, patterns: 5, flush: 0, reseed: 0, window_exp: 1,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag = 4'd6;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(100000);
    check_record(s, 0, 1'b0);
  endtask

  // Partition power-on reset mid-shift: outputs drop, the session aborts
  task automatic test_por_reset();
    session_t    s;
    int unsigned n;
    s = '{len: 8, patterns: 40, flush: 0, reseed: 0, window_exp: 2,
          ord: CAPTURE_FULL_HALF, db: 1, da: 1};
    tag = 4'd8;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    eng_cycles($urandom_range(200, 2000));
    por_n <= 1'b0;
    eng_cycles(1);
    #0.1;
    check(!clamp && !part_reset && !quiesce_req, "sequencing outputs low in power-on reset");
    check(!scan_en && shift_en == '0 && !capture_full && !capture_half, "enables low");
    eng_cycles(20);
    por_n <= 1'b1;
    n = 0;
    while (aborted_count == 0 && n < 2000) begin
      @(posedge cclk);
      n++;
    end
    check(aborted_count == 1 && aborted_payload[0][3:0] == 4'(STATUS_INVALID_STATE)
          && !aborted_payload[0][4], "abort with INVALID_STATE");
    eng_cycles(60);
    check(clamp && part_reset && quiesce_req, "held after the power-on reset");
    check(iso_hist[iso_hist.size() - 1].held, "held state reported");
    send(DN_RELEASE, tag, '0);
    wait_iso(ISO_IDLE, 400);
    eng_cycles(20);
    check(!clamp && !part_reset && !quiesce_req, "released");

    // First session after the reset
    s = '{len: 3, patterns: 3, flush: 1, reseed: 0, window_exp: 1,
          ord: CAPTURE_HALF, db: 2, da: 0};
    tag = 4'd9;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(100000);
    check_record(s, 0, 1'b0);
  endtask

  // A chain stuck at 0 fails the flush
  task automatic test_flush_fault();
    session_t    s;
    lhs_record_t r;
    s = '{len: 7, patterns: 2, flush: 1, reseed: 0, window_exp: 0,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag          = 4'd6;
    stuck_enable = 1'b1;
    stuck_chain  = $urandom_range(20, 250);
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(100000);
    check_record(s, 0, 1'b0);
    r = record();
    check(!r.flush_pass && r.flush_chain == 8'(stuck_chain) && !r.pass
          && r.status == STATUS_FAIL,
          $sformatf("flush fails at chain %0d (reported %0d)", stuck_chain, r.flush_chain));
    stuck_enable = 1'b0;
  endtask

  // A failed flush, then sessions without one on the same partition, with
  // the chain repaired and then broken again, and a clean flush at the end
  task automatic test_flush_stale();
    session_t    s;
    lhs_record_t r;
    s = '{len: 6, patterns: 3, flush: 1, reseed: 0, window_exp: 0,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag          = 4'd4;
    stuck_enable = 1'b1;
    stuck_chain  = $urandom_range(1, NUM_CHAINS - 1);
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(100000);
    check_record(s, 0, 1'b0);
    r = record();
    check(r.flush_run && !r.flush_pass && r.flush_chain == 8'(stuck_chain), $sformatf(
          "flush fails at chain %0d (reported %0d)", stuck_chain, r.flush_chain));
    eng_cycles(50);

    for (int unsigned k = 0; k < 3; k++) begin
      s = '{len: $urandom_range(2, MAX_LEN), patterns: 2, flush: (k == 2), reseed: 0,
            window_exp: 0, ord: CAPTURE_FULL, db: 0, da: 0};
      tag          = 4'(k + 5);
      stuck_enable = (k == 1);
      load_session(s);
      start_session(s, TOGGLE_PLAIN);
      wait_end(100000);
      check_record(s, 0, 1'b0);
      r = record();
      check(r.flush_run == s.flush && r.flush_pass == s.flush && r.flush_chain == 8'd0,
            $sformatf("session %0d after the failed flush: run %0d pass %0d chain %0d", k + 2,
                      r.flush_run, r.flush_pass, r.flush_chain));
      eng_cycles(50);
    end
    stuck_enable = 1'b0;
  endtask

  // Aborts at random points of the flush, plain, while paused and after a
  // resume. A short session first leaves its last stimulus on the chain
  // inputs, so that any fall back to it during the flush is visible.
  task automatic test_flush_abort();
    session_t    s;
    int unsigned seq;
    int unsigned d;
    int unsigned target;
    int unsigned n;
    int unsigned kind;
    int unsigned in_flush;
    s = '{len: 5, patterns: 2, flush: 0, reseed: 0, window_exp: 0,
          ord: CAPTURE_FULL, db: 0, da: 0};
    tag = 4'd2;
    load_session(s);
    start_session(s, TOGGLE_PLAIN);
    wait_end(100000);
    check_record(s, 0, 1'b0);
    eng_cycles(50);

    in_flush = 0;
    for (int unsigned k = 0; k < 8; k++) begin
      s = '{len: $urandom_range(1, 40), patterns: 3, flush: 1, reseed: 0, window_exp: 0,
            ord: CAPTURE_FULL, db: 0, da: 0};
      tag = 4'(k + 3);
      load_session(s);
      start_session(s, TOGGLE_PLAIN);
      d = $urandom_range(DIV_MIN, DIV_MAX);
      div_ok[d] = 1'b1;
      seq = send_rate(d, 1'b0, 1'b0, epoch);
      wait_rate_done(seq, 2000);
      settle_div(d);

      // Period of the flush in which the abort is sent, then a random offset
      target = $urandom_range(0, s.len + 1);
      n = 0;
      while (model_period <= target && n < 20000) begin
        eng_cycles(1);
        n++;
      end
      eng_cycles($urandom_range(0, 2 * d));
      kind = $urandom_range(0, 2);
      if (kind != 0) begin
        seq = send_rate(d, 1'b1, 1'b0, epoch);
        wait_rate_done(seq, 2000);
        pause_hold = 1'b1;
        eng_cycles($urandom_range(1, 40));
        if (kind == 2) begin
          pause_hold = 1'b0;
          div_ok[DIV_MAX] = 1'b1;
          seq = send_rate(DIV_MAX, 1'b0, 1'b0, epoch);
          wait_rate_done(seq, 2000);
          settle_div(DIV_MAX);
          eng_cycles($urandom_range(0, 40));
        end
      end
      if (model_period < s.len + 4) in_flush++;
      $display("abort %0d: %0d cells, divider %0d, %s, sent after %0d of %0d flush periods",
               k, s.len, d, kind == 0 ? "running" : kind == 1 ? "paused" : "resumed",
               model_period, s.len + 4);
      send(DN_ABORT, tag, '0);
      n = 0;
      while (aborted_count == 0 && n < 2000) begin
        @(posedge cclk);
        n++;
      end
      check(aborted_count == 1 && aborted_payload[0][3:0] == 4'(STATUS_SOFTWARE_ABORT)
            && !aborted_payload[0][4], "ABORTED with SOFTWARE_ABORT");
      pause_hold = 1'b0;
      eng_cycles(40);
      check(!scan_en && shift_en == '0 && clamp && part_reset, "partition held after abort");
      check(done_count == 0, "no DONE after abort");
      send(DN_RELEASE, tag, '0);
      n = 0;
      while ((clamp || part_reset || quiesce_req || quiesce_ack) && n < 2000) begin
        eng_cycles(1);
        n++;
      end
      check(!clamp && !part_reset && !quiesce_req, "released");
      eng_cycles(20);
    end
    check(in_flush >= 4, $sformatf("%0d of 8 aborts sent during the flush", in_flush));
  endtask

  // ===========================================================================
  // Memory sessions
  // ===========================================================================

`include "tb_lhs_eng_mem.svh"
`include "tb_lhs_eng_rep.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    `LHS_TB_SEED(seed)
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "basic";
    end
    sess_launch = $test$plusargs("launch=los") ? LAUNCH_LOS : LAUNCH_LOC;
    model_los   = 1'b0;
    errors        = 0;
    checks        = 0;
    mem_expected  = 1'b0;
    mem_port_seen = 1'b0;
    ack_delay     = 3;
    ack_never     = 1'b0;
    stuck_enable  = 1'b0;
    stuck_chain   = 0;
    chain_len     = 4;
    cycle         = 1;
    dbg_req       = '0;
    scan_en_q     = 1'b0;
    window_exact  = 1'b1;
    clear_model();
    reset_checker(1'b0, DIV_MAX);
    foreach (chains[c]) chains[c] = '0;
    launch_pending = 1'b1;
    reset_all();
    eng_cycles(50);
    check(iso_hist.size() != 0 && iso_hist[0].state == ISO_IDLE, "ISO_STATUS after link up");

    unique case (test_name)
      "basic":         test_basic();
      "rates":         test_rates();
      "orders":        test_orders();
      "pause_capture": test_pause_capture();
      "abort":         test_abort();
      "abort_late":    test_abort_late();
      "credit_gate":   test_credit_gate();
      "timeout":       test_timeout();
      "stall":         test_stall();
      "stall_window":  test_stall_window();
      "stall_raise":   test_stall_raise();
      "los_refuse":    test_los_refuse();
      "los_stall":     test_los_stall();
      "engine_reset":  test_engine_reset();
      "central_reset": test_central_reset();
      "flush_fault":   test_flush_fault();
      "flush_abort":   test_flush_abort();
      "flush_stale":   test_flush_stale();
      "por_reset":     test_por_reset();
      "por_iso":       test_por_iso();
      "mem":           test_mem();
      "mem_rates":     test_mem_rates();
      "mem_abort":     test_mem_abort();
      "mem_reset":     test_mem_reset();
      "mem_link":      test_mem_link();
      "rep_reset":     test_rep_reset();
      "unverified":    test_unverified();
      default:         fail($sformatf("unknown test %s", test_name));
    endcase

    eng_cycles(100);
    if (errors == 0 && checks > 5) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "timeout");
  end

endmodule

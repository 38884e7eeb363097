// =============================================================================
// tb_lhs_resp.sv
// Unit testbench of the response datapath
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_resp;
  import lhs_pkg::*;
  import lhs_tables_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #0.833 clk = ~clk;

  // Reset is asserted at time zero, ahead of the rising edge that a simulator
  // may give every clock at time zero
  initial rst_n = 1'b0;

  lhs_eng_cfg_t          cfg;
  logic                  load;
  logic [NUM_CHAINS-1:0] chain_out;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                  unload;
  logic                  step;
  logic                  pattern_done;
  logic                  last;
  logic [PRPG_W-1:0]     mask_seed;
  logic                  mask_seed_load;
  logic                  mask_wr_valid;
  logic [63:0]           mask_wr_data;
  logic                  exp_wr_valid;
  logic [63:0]           exp_wr_data;
  logic                  exp_credit;
  logic                  window_full;
  logic [MISR_W-1:0]     misr;
  logic                  fail;
  logic [PATTERN_W-1:0]  fail_window;
  logic [PATTERN_W-1:0]  windows;
  logic                  compared_all;

  lhs_resp dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .load_i           (load),
    .chain_out_i      (chain_out),
    .shift_en_i       (shift_en),
    .unload_i         (unload),
    .step_i           (step),
    .pattern_done_i   (pattern_done),
    .last_i           (last),
    .mask_seed_i      (mask_seed),
    .mask_seed_load_i (mask_seed_load),
    .mask_wr_valid_i  (mask_wr_valid),
    .mask_wr_data_i   (mask_wr_data),
    .exp_wr_valid_i   (exp_wr_valid),
    .exp_wr_data_i    (exp_wr_data),
    .exp_credit_o     (exp_credit),
    .window_full_o    (window_full),
    .misr_o           (misr),
    .fail_o           (fail),
    .fail_window_o    (fail_window),
    .windows_o        (windows),
    .compared_all_o   (compared_all)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  localparam int unsigned MAX_PATTERNS_TB = 80;
  localparam int unsigned MAX_LEN_TB      = 24;

  typedef logic [NUM_CHAINS-1:0] word_t;

  int unsigned errors;
  int unsigned checks;
  int unsigned full_stalls;
  int unsigned all_masked;

  // Session plan
  int unsigned patterns;
  int unsigned chain_len;
  int unsigned div;
  int unsigned done_delay;
  word_t       scan_data [MAX_PATTERNS_TB][MAX_LEN_TB];
  word_t       mask_entry [MASK_DEPTH];
  logic [63:0] pattern_seed [MAX_PATTERNS_TB];
  logic [63:0] snapshot [$];
  logic [63:0] expected [$];
  int          first_bad;

  function automatic logic [MISR_W-1:0] misr_step(logic [MISR_W-1:0] s, logic [MISR_W-1:0] in);
    logic [MISR_W-1:0] n;
    for (int i = 0; i < MISR_W; i++) begin
      n[i] = s[(i + 1) % MISR_W] ^ in[i];
      if (MISR_INJ_MASK[i]) n[i] ^= s[MISR_INJ_SRC[i]];
    end
    return n;
  endfunction

  function automatic logic [PRPG_W-1:0] mask_prpg_step(logic [PRPG_W-1:0] s);
    logic [PRPG_W-1:0] n;
    for (int i = 0; i < PRPG_W; i++) begin
      n[i] = s[(i + 1) % PRPG_W];
      if (MASK_PRPG_INJ_MASK[i]) n[i] ^= s[MASK_PRPG_INJ_SRC[i]];
    end
    return n;
  endfunction

  function automatic word_t expand(logic [PRPG_W-1:0] s);
    word_t m;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      m[c] = s[MASK_TAP_A[c]] & s[MASK_TAP_B[c]];
    end
    return m;
  endfunction

  function automatic logic [MISR_W-1:0] compact(word_t observed);
    logic [MISR_W-1:0] r;
    r = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      r[c % MISR_W] ^= observed[c];
    end
    return r;
  endfunction

  function automatic word_t mask_of(int unsigned u, ref logic [PRPG_W-1:0] mprpg);
    int unsigned count;
    case (cfg.mask_mode)
      MASK_MEMORY: begin
        count = (cfg.mask_count == 0) ? 1 : cfg.mask_count;
        return mask_entry[u % count];
      end
      MASK_PRPG: begin
        if (cfg.reseed) return expand(pattern_seed[u]);
        return expand(mprpg);
      end
      default: return '0;
    endcase
  endfunction

  // MISR after every unload, and the snapshots of the windows
  logic [MISR_W-1:0] misr_after [MAX_PATTERNS_TB];

  task automatic plan_model();
    logic [MISR_W-1:0] m;
    logic [PRPG_W-1:0] mprpg;
    int unsigned       window;
    m     = '0;
    mprpg = cfg.mask_seed;
    snapshot.delete();
    for (int unsigned u = 0; u < patterns; u++) begin
      word_t mask;
      mask = mask_of(u, mprpg);
      if (mask == '1) all_masked++;
      for (int unsigned s = 0; s < chain_len; s++) begin
        m = misr_step(m, compact(scan_data[u][s] & ~mask));
      end
      misr_after[u] = m;
      window = 1 << cfg.window_exp;
      if (((u + 1) % window == 0) || (u == patterns - 1)) begin
        snapshot.push_back(m);
      end
      mprpg = mask_prpg_step(mprpg);
    end
  endtask

  // ===========================================================================
  // Expected-value sender with credits
  // ===========================================================================

  int unsigned exp_credits;
  int unsigned exp_sent;
  int unsigned credit_pulses;
  int unsigned exp_slowness;
  bit          exp_hold;

  always @(posedge clk) begin
    if (exp_credit) begin
      credit_pulses++;
      exp_credits++;
    end
  end

  initial begin
    exp_wr_valid = 1'b0;
    exp_wr_data  = '0;
    forever begin
      @(posedge clk);
      #0.2;
      exp_wr_valid = 1'b0;
      if (rst_n && !exp_hold && (exp_sent < expected.size()) && (exp_credits != 0)
          && ($urandom_range(exp_slowness) == 0)) begin
        exp_wr_valid = 1'b1;
        exp_wr_data  = expected[exp_sent];
        exp_sent++;
        exp_credits--;
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic cycle();
    @(posedge clk);
    #0.2;
    shift_en       = '0;
    step           = 1'b0;
    pattern_done   = 1'b0;
    last           = 1'b0;
    mask_seed_load = 1'b0;
    mask_wr_valid  = 1'b0;
    load           = 1'b0;
    chain_out      = {8{$urandom}};
  endtask

  task automatic write_masks();
    int unsigned count;
    count = (cfg.mask_count == 0) ? 1 : cfg.mask_count;
    for (int unsigned e = 0; e < count; e++) begin
      for (int unsigned b = 0; b < MASK_BEATS; b++) begin
        mask_wr_valid = 1'b1;
        mask_wr_data  = mask_entry[e][b*64 +: 64];
        cycle();
        repeat ($urandom_range(2)) cycle();
      end
    end
  endtask

  // One shift period at divider div: group g fires at floor(g * div / 16)
  task automatic shift_period(int unsigned u, int unsigned s, bit unloading);
    for (int unsigned p = 0; p < div; p++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if ((g * div) / NUM_GROUPS == p) begin
          shift_en[g] = 1'b1;
          chain_out[g*CHAINS_PER_GRP +: CHAINS_PER_GRP] =
              unloading ? scan_data[u][s][g*CHAINS_PER_GRP +: CHAINS_PER_GRP] : 16'($urandom);
        end
      end
      unload = unloading;
      step   = (p == div - 1);
      cycle();
    end
  endtask

  task automatic check_misr(int unsigned u);
    checks++;
    if (misr !== misr_after[u]) begin
      errors++;
      $error("MISR after unload %0d is %h, expected %h", u, misr, misr_after[u]);
    end
  endtask

  // Blocks of load b and unload b - 1, as the engine sequences them
  task automatic run_session();
    int unsigned snaps_taken;
    int unsigned waits;
    snaps_taken = 0;
    for (int unsigned b = 0; b <= patterns; b++) begin
      bit unloading;
      bit closes;
      unloading = (b != 0);
      closes    = unloading && ((((b - 1) + 1) % (1 << cfg.window_exp) == 0) || (b == patterns));

      // Window boundary: wait while the buffer is full, and compare the flag
      // with the model after the sender has been quiet for three cycles
      if (closes) begin
        exp_hold = 1'b1;
        repeat (3) cycle();
        checks++;
        if (window_full !== (snaps_taken >= exp_sent + SIG_DEPTH)) begin
          errors++;
          $error("window_full_o %b with %0d snapshots and %0d expected values",
                 window_full, snaps_taken, exp_sent);
        end
        exp_hold = 1'b0;
        waits = 0;
        while (window_full) begin
          cycle();
          full_stalls++;
          waits++;
          if (waits > 20000) begin
            errors++;
            $error("window_full_o never fell");
            return;
          end
        end
      end

      if ((b < patterns) && cfg.reseed && (cfg.mask_mode == MASK_PRPG)) begin
        mask_seed      = pattern_seed[b];
        mask_seed_load = 1'b1;
        cycle();
      end

      for (int unsigned s = 0; s < chain_len; s++) begin
        if ($urandom_range(7) == 0) repeat ($urandom_range(3, 1)) cycle();
        // Quiet sender over the last period, so the flag below is exact
        if (closes && (s == chain_len - 1)) exp_hold = 1'b1;
        shift_period(b - 1, s, unloading);
      end
      unload = 1'b0;

      // The snapshot counts against the buffer from the cycle after
      // pattern_done_i, before it is pushed
      if (unloading) begin
        repeat (done_delay) cycle();
        pattern_done = 1'b1;
        last         = (b == patterns);
        cycle();
        if (closes) begin
          snaps_taken++;
          checks++;
          if (window_full !== (snaps_taken >= exp_sent + SIG_DEPTH)) begin
            errors++;
            $error("window_full_o %b after pattern_done_i with %0d snapshots and %0d expected values",
                   window_full, snaps_taken, exp_sent);
          end
          exp_hold = 1'b0;
        end
      end

      // Capture window of two to six cycles
      if (b < patterns) repeat ($urandom_range(6, 2)) cycle();
      repeat (3) cycle();
      if (unloading) check_misr(b - 1);
    end
  endtask

  task automatic session(mask_mode_e mask_mode, bit reseed, int unsigned window_exp,
                         int unsigned pattern_count, int unsigned len, bit corrupt);
    cfg             = '0;
    cfg.mask_mode   = mask_mode;
    cfg.reseed      = reseed;
    cfg.window_exp  = WINDOW_EXP_W'(window_exp);
    cfg.mask_count  = MASK_COUNT_W'($urandom_range(1) ? $urandom_range(8, 1)
                                                      : $urandom_range(MASK_DEPTH, 0));
    cfg.mask_seed   = {$urandom, $urandom};
    patterns        = pattern_count;
    chain_len       = len;
    div             = $urandom_range(DIV_MAX, DIV_MIN);
    done_delay      = $urandom_range(1);

    for (int unsigned u = 0; u < patterns; u++) begin
      pattern_seed[u] = {$urandom, $urandom};
      for (int unsigned s = 0; s < chain_len; s++) begin
        scan_data[u][s] = {8{$urandom}};
      end
    end
    for (int unsigned e = 0; e < MASK_DEPTH; e++) begin
      mask_entry[e] = {8{$urandom}} & {8{$urandom}};
    end
    // One mask entry and one reseeded mask seed block every chain
    mask_entry[$urandom_range((cfg.mask_count == 0) ? 0 : cfg.mask_count - 1)] = '1;
    pattern_seed[$urandom_range(patterns - 1)] = '1;

    plan_model();
    expected  = snapshot;
    first_bad = -1;
    if (corrupt) begin
      for (int w = 0; w < expected.size(); w++) begin
        if ($urandom_range(3) == 0) begin
          logic [63:0] wrong;
          wrong = expected[w];
          wrong[$urandom_range(63)] ^= 1'b1;
          expected[w] = wrong;
          if (first_bad < 0) first_bad = w;
        end
      end
    end

    // Configuration complete
    exp_hold = 1'b1;
    load     = 1'b1;
    cycle();
    exp_sent      = 0;
    exp_credits   = SIG_DEPTH;
    credit_pulses = 0;
    if (mask_mode == MASK_MEMORY) write_masks();
    repeat (4) cycle();
    exp_hold = 1'b0;

    run_session();

    // Every window compared
    begin
      int unsigned waits;
      waits = 0;
      while (!compared_all && waits < 5000) begin
        cycle();
        waits++;
      end
    end
    checks += 6;
    if (!compared_all) begin
      errors++;
      $error("compared_all_o never rose");
    end
    if (windows !== PATTERN_W'(snapshot.size())) begin
      errors++;
      $error("windows_o %0d, expected %0d", windows, snapshot.size());
    end
    if (fail !== (first_bad >= 0)) begin
      errors++;
      $error("fail_o %b, expected %b", fail, first_bad >= 0);
    end
    if ((first_bad >= 0) && (fail_window !== PATTERN_W'(first_bad))) begin
      errors++;
      $error("fail_window_o %0d, expected %0d", fail_window, first_bad);
    end
    if ((first_bad < 0) && (fail_window !== NO_FAIL_WINDOW)) begin
      errors++;
      $error("fail_window_o %0d without a failure", fail_window);
    end
    if (credit_pulses != snapshot.size()) begin
      errors++;
      $error("%0d expected credits for %0d windows", credit_pulses, snapshot.size());
    end
    $display("session: mask mode %0d reseed %0d window 2^%0d patterns %0d length %0d div %0d: %0d windows, fail %0b",
             mask_mode, reseed, window_exp, pattern_count, len, div, windows, fail);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    checks         = 0;
    full_stalls    = 0;
    all_masked     = 0;
    cfg            = '0;
    load           = 1'b0;
    shift_en       = '0;
    unload         = 1'b0;
    step           = 1'b0;
    pattern_done   = 1'b0;
    last           = 1'b0;
    mask_seed      = '0;
    mask_seed_load = 1'b0;
    mask_wr_valid  = 1'b0;
    mask_wr_data   = '0;
    chain_out      = '0;
    exp_hold       = 1'b1;
    exp_slowness   = 2;

    repeat (3) cycle();
    rst_n = 1'b1;
    repeat (2) cycle();

    session(MASK_NONE,   1'b0, 0, 12, 9,  1'b0);
    session(MASK_MEMORY, 1'b0, 2, 30, 5,  1'b0);
    session(MASK_PRPG,   1'b0, 1, 20, 7,  1'b1);
    session(MASK_PRPG,   1'b1, 3, 27, 4,  1'b0);
    session(MASK_MEMORY, 1'b1, 0, 16, 1,  1'b1);
    session(MASK_NONE,   1'b0, 5, 9,  12, 1'b1);

    // Slow expected values fill the buffer and stall the windows
    exp_slowness = 60;
    session(MASK_PRPG,   1'b0, 0, 70, 2,  1'b0);
    exp_slowness = 2;

    // Reset in mid-session, then a session right after
    fork
      session(MASK_MEMORY, 1'b0, 0, 40, 10, 1'b0);
      begin
        repeat (300) @(posedge clk);
        #0.3;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    shift_en       = '0;
    unload         = 1'b0;
    step           = 1'b0;
    pattern_done   = 1'b0;
    last           = 1'b0;
    mask_seed_load = 1'b0;
    mask_wr_valid  = 1'b0;
    load           = 1'b0;
    repeat (2) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    checks++;
    if ((misr !== '0) || fail || (windows !== '0) || window_full) begin
      errors++;
      $error("state not cleared by reset");
    end
    session(MASK_PRPG, 1'b1, 1, 10, 6, 1'b1);

    repeat (4) cycle();
    $display("%0d cycles stalled on a full signature buffer, %0d unloads fully masked",
             full_stalls, all_masked);
    checks++;
    if (all_masked == 0) begin
      errors++;
      $error("no unload was fully masked");
    end
    checks++;
    if (full_stalls == 0) begin
      errors++;
      $error("the signature buffer never filled");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule

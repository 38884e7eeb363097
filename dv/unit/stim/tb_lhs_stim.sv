// =============================================================================
// tb_lhs_stim.sv
// Unit testbench of the stimulus datapath
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_stim;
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
  logic                  pattern;
  logic                  step;
  logic [NUM_CHAINS-1:0] chain_in;
  logic [PRPG_W-1:0]     prpg;
  logic                  seed_wr_valid;
  logic [63:0]           seed_wr_data;
  logic                  seed_wr_ready;
  logic                  seed_ready;
  logic [PRPG_W-1:0]     mask_seed;
  logic                  seed_credit;
  logic [63:0]           bist_rdata;

  // The seed memory stays with the ring: no memory session here
  lhs_stim dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .load_i          (load),
    .pattern_i       (pattern),
    .step_i          (step),
    .chain_in_o      (chain_in),
    .prpg_o          (prpg),
    .seed_wr_valid_i (seed_wr_valid),
    .seed_wr_data_i  (seed_wr_data),
    .seed_wr_ready_o (seed_wr_ready),
    .seed_ready_o    (seed_ready),
    .mask_seed_o     (mask_seed),
    .seed_credit_o   (seed_credit),
    .seed_busy_o     (),
    .bist_sel_i      (1'b0),
    .bist_req_i      (1'b0),
    .bist_we_i       (1'b0),
    .bist_addr_i     ('0),
    .bist_wdata_i    ('0),
    .bist_rdata_o    (bist_rdata)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;

  logic [PRPG_W-1:0]        m_prpg;
  logic [WEIGHT_PRPG_W-1:0] m_weight;
  logic                     m_first;
  logic [NUM_CHAINS-1:0]    m_chain;
  logic [PRPG_W-1:0]        m_mask_seed;
  logic [63:0]              m_ring[$];

  function automatic logic [PRPG_W-1:0] prpg_step(logic [PRPG_W-1:0] s);
    logic [PRPG_W-1:0] n;
    for (int i = 0; i < PRPG_W; i++) begin
      n[i] = s[(i + 1) % PRPG_W];
      if (PRPG_INJ_MASK[i]) n[i] ^= s[PRPG_INJ_SRC[i]];
    end
    return n;
  endfunction

  function automatic logic [WEIGHT_PRPG_W-1:0] weight_step(logic [WEIGHT_PRPG_W-1:0] s);
    logic [WEIGHT_PRPG_W-1:0] n;
    for (int i = 0; i < WEIGHT_PRPG_W; i++) begin
      n[i] = s[(i + 1) % WEIGHT_PRPG_W];
      if (WEIGHT_INJ_MASK[i]) n[i] ^= s[WEIGHT_INJ_SRC[i]];
    end
    return n;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] phase_shift(logic [PRPG_W-1:0] s);
    logic [NUM_CHAINS-1:0] p;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      p[c] = s[PS_TAP_A[c]] ^ s[PS_TAP_B[c]] ^ s[PS_TAP_C[c]];
    end
    return p;
  endfunction

  function automatic bit group_fresh(int g);
    bit a;
    bit b;
    bit c;
    a = m_weight[WEIGHT_TAP_A[g]];
    b = m_weight[WEIGHT_TAP_B[g]];
    c = m_weight[WEIGHT_TAP_C[g]];
    if (m_first) return 1'b1;
    case (cfg.mode)
      TOGGLE_HALF:  return a;
      TOGGLE_QUART: return a && b;
      TOGGLE_EIGHT: return a && b && c;
      default:      return 1'b1;
    endcase
  endfunction

  function automatic void model_step();
    logic [NUM_CHAINS-1:0] fresh_data;
    fresh_data = phase_shift(m_prpg);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_fresh(g)) begin
        m_chain[g*CHAINS_PER_GRP +: CHAINS_PER_GRP] = fresh_data[g*CHAINS_PER_GRP +: CHAINS_PER_GRP];
      end
    end
    m_prpg   = prpg_step(m_prpg);
    m_weight = weight_step(m_weight);
    m_first  = 1'b0;
  endfunction

  function automatic int unsigned words_per_pattern();
    return (cfg.reseed && (cfg.mask_mode == MASK_PRPG)) ? 2 : 1;
  endfunction

  // ===========================================================================
  // Checks every cycle
  // ===========================================================================

  int unsigned credits;
  int unsigned accepted;

  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (chain_in !== m_chain) begin
        errors++;
        $error("chain inputs differ from the model: got %h expected %h", chain_in, m_chain);
      end
      checks++;
      if (prpg !== m_prpg) begin
        errors++;
        $error("PRPG state differs from the model: got %h expected %h", prpg, m_prpg);
      end
      if (seed_ready && (m_ring.size() < words_per_pattern())) begin
        errors++;
        $error("seed_ready_o with %0d words in the ring", m_ring.size());
      end
    end
  end

  // ===========================================================================
  // Seed writer
  // ===========================================================================

  logic [63:0] pending[$];
  int unsigned valid_percent = 75;

  always @(posedge clk) begin
    if (seed_credit) begin
      credits++;
    end
  end

  initial begin
    seed_wr_valid = 1'b0;
    seed_wr_data  = '0;
    forever begin
      bit taken;
      @(posedge clk);
      taken = seed_wr_valid && seed_wr_ready && rst_n && !load;
      if (taken) begin
        m_ring.push_back(seed_wr_data);
        void'(pending.pop_front());
        accepted++;
      end
      #0.2;
      if (taken) begin
        seed_wr_valid = 1'b0;
      end
      if (!rst_n) begin
        seed_wr_valid = 1'b0;
      end else if (!seed_wr_valid && (pending.size() != 0)
                   && (accepted - credits < SEED_DEPTH)
                   && ($urandom_range(99) < valid_percent)) begin
        seed_wr_valid = 1'b1;
        seed_wr_data  = pending[0];
      end
    end
  end

  // ===========================================================================
  // Stimulus tasks
  // ===========================================================================

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #0.2;
  endtask

  task automatic do_load();
    load = 1'b1;
    @(posedge clk);
    m_prpg   = cfg.prpg_seed;
    m_weight = cfg.weight_seed;
    m_first  = 1'b1;
    m_ring.delete();
    #0.2;
    load = 1'b0;
  endtask

  task automatic do_step();
    step = 1'b1;
    @(posedge clk);
    model_step();
    #0.2;
    step = 1'b0;
  endtask

  task automatic do_pattern();
    int unsigned wait_cycles;
    if (cfg.reseed) begin
      wait_cycles = 0;
      while (!seed_ready) begin
        idle(1);
        wait_cycles++;
        if (wait_cycles > 4000) begin
          errors++;
          $error("seed_ready_o never rose (%0d words waiting)", m_ring.size());
          return;
        end
      end
    end
    pattern = 1'b1;
    @(posedge clk);
    m_first = 1'b1;
    if (cfg.reseed) begin
      m_prpg = m_ring.pop_front();
      if (words_per_pattern() == 2) begin
        m_mask_seed = m_ring.pop_front();
      end
    end
    #0.2;
    pattern = 1'b0;
    if (words_per_pattern() == 2) begin
      checks++;
      if (mask_seed !== m_mask_seed) begin
        errors++;
        $error("mask_seed_o %h expected %h", mask_seed, m_mask_seed);
      end
    end
  endtask

  // Patterns of random length with random gaps between the pulses
  task automatic run_patterns(int unsigned patterns, int unsigned max_len);
    for (int unsigned p = 0; p < patterns; p++) begin
      int unsigned len;
      len = $urandom_range(max_len, 1);
      idle($urandom_range(3, 1));
      do_pattern();
      for (int unsigned s = 0; s < len; s++) begin
        idle($urandom_range(4, 0));
        do_step();
      end
    end
  endtask

  task automatic new_session(toggle_mode_e mode, bit reseed, mask_mode_e mask_mode);
    cfg             = '0;
    cfg.mode        = mode;
    cfg.reseed      = reseed;
    cfg.mask_mode   = mask_mode;
    cfg.prpg_seed   = {$urandom, $urandom};
    cfg.weight_seed = $urandom;
    cfg.mask_seed   = {$urandom, $urandom};
    do_load();
    // Every credit of the previous session is returned by now
    credits  = 0;
    accepted = 0;
  endtask

  task automatic queue_seeds(int unsigned words);
    repeat (words) pending.push_back({$urandom, $urandom});
  endtask

  // ===========================================================================
  // Toggle measurement
  // ===========================================================================

  task automatic measure_toggles(toggle_mode_e mode, int unsigned shifts, output real rate);
    longint unsigned toggles;
    logic [NUM_CHAINS-1:0] previous;
    new_session(mode, 1'b0, MASK_NONE);
    do_pattern();
    do_step();
    toggles = 0;
    for (int unsigned s = 1; s < shifts; s++) begin
      previous = chain_in;
      do_step();
      toggles += $countones(chain_in ^ previous);
    end
    rate = real'(toggles) / (real'(shifts - 1) * real'(NUM_CHAINS));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    real rate_plain;
    real rate_half;
    real rate_quart;
    real rate_eight;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    checks  = 0;
    load    = 1'b0;
    pattern = 1'b0;
    step    = 1'b0;
    cfg     = '0;

    m_prpg   = '0;
    m_weight = '0;
    m_first  = 1'b1;
    m_chain  = '0;

    idle(3);
    rst_n = 1'b1;
    idle(2);

    // Plain mode, continuous PRPG
    new_session(TOGGLE_PLAIN, 1'b0, MASK_NONE);
    run_patterns(6, 40);

    // Low-toggle weights, continuous PRPG
    for (int m = 1; m < 4; m++) begin
      new_session(toggle_mode_e'(m), 1'b0, MASK_NONE);
      run_patterns(6, 60);
    end

    // Reseeding, one word per pattern
    new_session(TOGGLE_PLAIN, 1'b1, MASK_MEMORY);
    queue_seeds(40);
    run_patterns(40, 12);
    idle(20);
    checks++;
    if (credits != 40) begin
      errors++;
      $error("%0d seed credits for 40 words", credits);
    end

    // Reseeding with mask seeds, low-toggle, slow writer
    valid_percent = 20;
    new_session(TOGGLE_QUART, 1'b1, MASK_PRPG);
    queue_seeds(2 * 30);
    run_patterns(30, 8);
    valid_percent = 75;
    idle(20);
    checks++;
    if (credits != 60) begin
      errors++;
      $error("%0d seed credits for 60 words", credits);
    end

    // Ring wrap: more words than the ring holds, patterns of one shift
    new_session(TOGGLE_HALF, 1'b1, MASK_PRPG);
    queue_seeds(2 * 300);
    run_patterns(300, 2);

    // A new session empties the ring of words left over
    new_session(TOGGLE_PLAIN, 1'b1, MASK_NONE);
    queue_seeds(8);
    idle(30);
    new_session(TOGGLE_PLAIN, 1'b1, MASK_NONE);
    idle(2);
    checks++;
    if (seed_ready) begin
      errors++;
      $error("seed_ready_o after a new session with no words written");
    end
    queue_seeds(5);
    run_patterns(5, 6);

    // Reset in mid-traffic, then a write in the first cycle after it
    new_session(TOGGLE_EIGHT, 1'b1, MASK_PRPG);
    queue_seeds(20);
    run_patterns(3, 10);
    rst_n = 1'b0;
    pending.delete();
    m_prpg   = '0;
    m_weight = '0;
    m_first  = 1'b1;
    m_chain  = '0;
    m_ring.delete();
    idle(2);
    checks++;
    if (seed_wr_ready) begin
      errors++;
      $error("seed_wr_ready_o high during reset");
    end
    rst_n = 1'b1;
    credits  = 0;
    accepted = 0;
    cfg.reseed    = 1'b1;
    cfg.mask_mode = MASK_MEMORY;
    queue_seeds(4);
    run_patterns(4, 5);

    // Chain-input toggle rate over long loads
    measure_toggles(TOGGLE_PLAIN, 4000, rate_plain);
    measure_toggles(TOGGLE_HALF,  4000, rate_half);
    measure_toggles(TOGGLE_QUART, 8000, rate_quart);
    measure_toggles(TOGGLE_EIGHT, 4000, rate_eight);
    $display("toggle rate: plain %5.2f%%  1/2 %5.2f%%  1/4 %5.2f%%  1/8 %5.2f%%",
             100.0 * rate_plain, 100.0 * rate_half, 100.0 * rate_quart, 100.0 * rate_eight);
    checks++;
    if (rate_quart > 0.25) begin
      errors++;
      $error("weight 1/4 toggle rate %5.2f%% is above 25%%", 100.0 * rate_quart);
    end

    idle(4);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule

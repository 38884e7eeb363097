// =============================================================================
// tb_galois_dump.sv
// Dumps datapath sequences for the GF(2) checks
// =============================================================================

`timescale 1ns / 1ps

module tb_galois_dump;
  import lhs_pkg::*;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #0.1 rst_n = 1'b0;

  always #0.833 clk = ~clk;

  lhs_eng_cfg_t          cfg;
  logic                  load;
  logic                  pattern;
  logic                  step;
  logic [NUM_CHAINS-1:0] chain_in;
  logic                  seed_wr_valid;
  logic [63:0]           seed_wr_data;
  logic                  seed_wr_ready;
  logic                  seed_ready;
  logic [PRPG_W-1:0]     stim_mask_seed;
  logic                  seed_credit;

  logic [NUM_CHAINS-1:0] chain_out;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                  unload;
  logic                  pattern_done;
  logic                  exp_credit;
  logic                  window_full;
  logic [MISR_W-1:0]     misr;
  logic                  fail;
  logic [PATTERN_W-1:0]  fail_window;
  logic [PATTERN_W-1:0]  windows;
  logic                  compared_all;

  lhs_stim u_stim (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .load_i          (load),
    .pattern_i       (pattern),
    .step_i          (step),
    .chain_in_o      (chain_in),
    .seed_wr_valid_i (seed_wr_valid),
    .seed_wr_data_i  (seed_wr_data),
    .seed_wr_ready_o (seed_wr_ready),
    .seed_ready_o    (seed_ready),
    .mask_seed_o     (stim_mask_seed),
    .seed_credit_o   (seed_credit),
    .bist_sel_i      (1'b0),
    .bist_req_i      (1'b0),
    .bist_we_i       (1'b0),
    .bist_addr_i     ('0),
    .bist_wdata_i    ('0),
    .bist_rdata_o    ()
  );

  lhs_resp u_resp (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .load_i           (load),
    .chain_out_i      (chain_out),
    .shift_en_i       (shift_en),
    .unload_i         (unload),
    .step_i           (step),
    .pattern_done_i   (pattern_done),
    .last_i           (1'b0),
    .mask_seed_i      ('0),
    .mask_seed_load_i (1'b0),
    .mask_wr_valid_i  (1'b0),
    .mask_wr_data_i   ('0),
    .exp_wr_valid_i   (1'b0),
    .exp_wr_data_i    ('0),
    .exp_credit_o     (exp_credit),
    .window_full_o    (window_full),
    .misr_o           (misr),
    .fail_o           (fail),
    .fail_window_o    (fail_window),
    .windows_o        (windows),
    .compared_all_o   (compared_all)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================

  int out;

  task automatic cycle();
    @(posedge clk);
    #0.2;
    load         = 1'b0;
    pattern      = 1'b0;
    step         = 1'b0;
    shift_en     = '0;
    pattern_done = 1'b0;
  endtask

  task automatic do_load();
    load = 1'b1;
    cycle();
  endtask

  // One shift period at divider 4 with the given scan-out data
  task automatic period(logic [NUM_CHAINS-1:0] data);
    for (int p = 0; p < 4; p++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((g * 4) / NUM_GROUPS == p) begin
          shift_en[g] = 1'b1;
          chain_out[g*CHAINS_PER_GRP +: CHAINS_PER_GRP] = data[g*CHAINS_PER_GRP +: CHAINS_PER_GRP];
        end
      end
      step = (p == 3);
      cycle();
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Stimulus PRPG, weighting PRPG and phase shifter after each step
  task automatic phase_sequence(int steps);
    cfg.mode = TOGGLE_PLAIN;
    void'($value$plusargs("prpg_seed=%h", cfg.prpg_seed));
    void'($value$plusargs("weight_seed=%h", cfg.weight_seed));
    do_load();
    pattern = 1'b1;
    cycle();
    for (int t = 0; t < steps; t++) begin
      $fdisplay(out, "S %016h %08h", u_stim.prpg_q, u_stim.weight_q);
      step = 1'b1;
      cycle();
      $fdisplay(out, "C %064h", chain_in);
    end
  endtask

  // MISR after each unload period of random scan-out data
  task automatic phase_misr(int steps);
    logic [NUM_CHAINS-1:0] data;
    cfg.mask_mode = MASK_NONE;
    do_load();
    unload = 1'b1;
    for (int t = 0; t < steps; t++) begin
      data = {8{$urandom}};
      period(data);
      repeat (3) cycle();
      $fdisplay(out, "M %064h %016h", data, misr);
    end
    unload = 1'b0;
  endtask

  // Mask PRPG state and expanded mask of each unload
  task automatic phase_mask(int unloads);
    // The longest window keeps the signature buffer empty
    cfg.mask_mode  = MASK_PRPG;
    cfg.window_exp = WINDOW_EXP_W'(WINDOW_EXP_MAX);
    void'($value$plusargs("mask_seed=%h", cfg.mask_seed));
    do_load();
    step = 1'b1;
    cycle();
    repeat (4) cycle();
    for (int u = 0; u < unloads; u++) begin
      $fdisplay(out, "K %064h", u_resp.u_mask.mask_q);
      pattern_done = 1'b1;
      cycle();
      repeat (4) cycle();
    end
  endtask

  // Chain inputs of reseeded loads, one seed per pattern from a file
  task automatic phase_cubes(int len);
    string       file;
    int          seeds_in;
    logic [63:0] seed;
    cfg.reseed = 1'b1;
    void'($value$plusargs("weight_seed=%h", cfg.weight_seed));
    void'($value$plusargs("mode=%d", cfg.mode));
    void'($value$plusargs("seeds=%s", file));
    do_load();
    seeds_in = $fopen(file, "r");
    while ($fscanf(seeds_in, "%h", seed) == 1) begin
      seed_wr_valid = 1'b1;
      seed_wr_data  = seed;
      do begin
        @(posedge clk);
      end while (!seed_wr_ready);
      #0.2;
      seed_wr_valid = 1'b0;
      while (!seed_ready) cycle();
      pattern = 1'b1;
      cycle();
      for (int s = 0; s < len; s++) begin
        step = 1'b1;
        cycle();
        $fdisplay(out, "C %064h", chain_in);
      end
      $fdisplay(out, "P");
    end
    $fclose(seeds_in);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string phase;
    string file;
    int    count;
    int    seed;

    cfg           = '0;
    load          = 1'b0;
    pattern       = 1'b0;
    step          = 1'b0;
    seed_wr_valid = 1'b0;
    seed_wr_data  = '0;
    chain_out     = '0;
    shift_en      = '0;
    unload        = 1'b0;
    pattern_done  = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("phase=%s", phase)) phase = "sequence";
    if (!$value$plusargs("out=%s", file)) file = "dump.txt";
    if (!$value$plusargs("count=%d", count)) count = 300;
    out = $fopen(file, "w");

    repeat (3) cycle();
    rst_n = 1'b1;
    repeat (2) cycle();

    case (phase)
      "sequence": phase_sequence(count);
      "misr":     phase_misr(count);
      "mask":     phase_mask(count);
      "cubes":    phase_cubes(count);
      default:    $fatal(1, "unknown phase %s", phase);
    endcase

    $fclose(out);
    $display("dump complete: %s", file);
    $finish;
  end

endmodule

// =============================================================================
// lhs_stim.sv
// Ring-generator PRPG, phase shifter and low-toggle hold
// =============================================================================

`include "lhs_assert.svh"

module lhs_stim
  import lhs_pkg::*;
  import lhs_tables_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  lhs_eng_cfg_t                  cfg_i,
  input  logic                          load_i,
  input  logic                          pattern_i,
  input  logic                          step_i,
  output logic         [NUM_CHAINS-1:0] chain_in_o,
  output logic         [    PRPG_W-1:0] prpg_o,

  // Seed ring
  input  logic              seed_wr_valid_i,
  input  logic [      63:0] seed_wr_data_i,
  output logic              seed_wr_ready_o,
  output logic              seed_ready_o,
  output logic [PRPG_W-1:0] mask_seed_o,
  output logic              seed_credit_o,
  output logic              seed_busy_o,

  // Seed memory port of the memory BIST unit
  input  logic                   bist_sel_i,
  input  logic                   bist_req_i,
  input  logic                   bist_we_i,
  input  logic [SEED_ADDR_W-1:0] bist_addr_i,
  input  logic [           63:0] bist_wdata_i,
  output logic [           63:0] bist_rdata_o
);

  // ===========================================================================
  // Seed ring
  // ===========================================================================

  logic              reseed_take;
  logic              two_words;
  logic [PRPG_W-1:0] ring_seed;

  assign reseed_take = pattern_i && cfg_i.reseed;
  assign two_words   = cfg_i.reseed && (cfg_i.mask_mode == MASK_PRPG);

  lhs_seed_ring u_ring (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (load_i),
    .two_words_i (two_words),
    .wr_valid_i  (seed_wr_valid_i),
    .wr_data_i   (seed_wr_data_i),
    .wr_ready_o  (seed_wr_ready_o),
    .take_i      (reseed_take),
    .ready_o     (seed_ready_o),
    .seed_o      (ring_seed),
    .mask_seed_o (mask_seed_o),
    .credit_o    (seed_credit_o),
    .busy_o      (seed_busy_o),
    .bist_sel_i  (bist_sel_i),
    .bist_req_i  (bist_req_i),
    .bist_we_i   (bist_we_i),
    .bist_addr_i (bist_addr_i),
    .bist_wdata_i(bist_wdata_i),
    .bist_rdata_o(bist_rdata_o)
  );

  // ===========================================================================
  // Stimulus PRPG
  // ===========================================================================

  logic [PRPG_W-1:0] prpg_q;
  logic [PRPG_W-1:0] prpg_next;

  for (genvar i = 0; i < PRPG_W; i++) begin : g_prpg
    if (PRPG_INJ_MASK[i]) begin : g_inject
      assign prpg_next[i] = prpg_q[(i+1)%PRPG_W] ^ prpg_q[PRPG_INJ_SRC[i]];
    end else begin : g_shift
      assign prpg_next[i] = prpg_q[(i+1)%PRPG_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prpg_q <= '0;
    end else if (load_i) begin
      prpg_q <= cfg_i.prpg_seed;
    end else if (reseed_take) begin
      prpg_q <= ring_seed;
    end else if (step_i) begin
      prpg_q <= prpg_next;
    end
  end

  // ===========================================================================
  // Weighting PRPG
  // ===========================================================================

  logic [WEIGHT_PRPG_W-1:0] weight_q;
  logic [WEIGHT_PRPG_W-1:0] weight_next;

  for (genvar i = 0; i < WEIGHT_PRPG_W; i++) begin : g_weight
    if (WEIGHT_INJ_MASK[i]) begin : g_inject
      assign weight_next[i] = weight_q[(i+1)%WEIGHT_PRPG_W] ^ weight_q[WEIGHT_INJ_SRC[i]];
    end else begin : g_shift
      assign weight_next[i] = weight_q[(i+1)%WEIGHT_PRPG_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else if (load_i) begin
      weight_q <= cfg_i.weight_seed;
    end else if (step_i) begin
      weight_q <= weight_next;
    end
  end

  // ===========================================================================
  // Fresh or hold per group
  // ===========================================================================

  // first_q marks the first shift of a load, which is always fresh
  logic                  first_q;
  logic [NUM_GROUPS-1:0] fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (load_i || pattern_i) begin
      first_q <= 1'b1;
    end else if (step_i) begin
      first_q <= 1'b0;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_fresh
    logic bit_a;
    logic bit_b;
    logic bit_c;

    assign bit_a = weight_q[WEIGHT_TAP_A[g]];
    assign bit_b = weight_q[WEIGHT_TAP_B[g]];
    assign bit_c = weight_q[WEIGHT_TAP_C[g]];

    always_comb begin
      unique case (cfg_i.mode)
        TOGGLE_HALF:  fresh[g] = first_q || bit_a;
        TOGGLE_QUART: fresh[g] = first_q || (bit_a && bit_b);
        TOGGLE_EIGHT: fresh[g] = first_q || (bit_a && bit_b && bit_c);
        default:      fresh[g] = 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Phase shifter and chain-input registers
  // ===========================================================================

  logic [NUM_CHAINS-1:0] phase;
  logic [NUM_CHAINS-1:0] chain_in_q;

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_phase
    assign phase[c] = prpg_q[PS_TAP_A[c]] ^ prpg_q[PS_TAP_B[c]] ^ prpg_q[PS_TAP_C[c]];
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_chain_in
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chain_in_q[g*CHAINS_PER_GRP+:CHAINS_PER_GRP] <= '0;
      end else if (step_i && fresh[g]) begin
        chain_in_q[g*CHAINS_PER_GRP+:CHAINS_PER_GRP] <= phase[g*CHAINS_PER_GRP+:CHAINS_PER_GRP];
      end
    end
  end

  assign chain_in_o = chain_in_q;
  assign prpg_o     = prpg_q;

  // ===========================================================================
  // Configuration fields used elsewhere
  // ===========================================================================

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.mask_seed, cfg_i.dead_after, cfg_i.dead_before, cfg_i.order,
                        cfg_i.mask_count, cfg_i.flush, cfg_i.window_exp, cfg_i.pattern_count,
                        cfg_i.chain_len, cfg_i.launch};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_load_alone, load_i |-> !pattern_i && !step_i, clk_i, rst_ni)
  `LHS_ASSERT(a_pattern_before_step, pattern_i |-> !step_i, clk_i, rst_ni)
  `LHS_ASSERT(a_take_needs_seed, reseed_take |-> seed_ready_o, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN(a_chain_in_known, chain_in_q, clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_sess_rules.sv
// Descriptor word rules of both session kinds
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_rules
  import lhs_pkg::*;
  import lhs_dma_pkg::DESC_IDX_W;
(
  // Clock and reset for the assertions only
  input logic clk_i,
  input logic rst_ni,

  // Word as it arrives
  input logic [          63:0] word_i,
  input logic [DESC_IDX_W-1:0] index_i,

  // Logic descriptor: the session's toggle mode, launch kind and its word 0
  input toggle_mode_e        mode_i,
  input launch_e             launch_i,
  input logic         [63:0] word0_i,

  // Memory descriptor: ELEMENTS, and the entry word 0 in force
  input logic [            3:0] elements_i,
  input logic [            1:0] spare_rows_i,
  input logic [            1:0] spare_ios_i,
  input logic [ MEM_ADDR_W-1:0] row_mask_i,
  input logic [MEM_WIDTH_W-1:0] width_i,

  // Logic descriptor word failed, and its stream lengths and addresses
  output logic                  logic_bad_o,
  output logic [          21:0] seed_words_o,
  output logic [           8:0] mask_beats_o,
  output logic [          21:0] exp_words_o,
  output logic [AXI_ADDR_W-1:0] seed_addr_o,
  output logic [AXI_ADDR_W-1:0] mask_addr_o,
  output logic [AXI_ADDR_W-1:0] exp_addr_o,

  // Memory descriptor word failed, and the fields later words are checked on
  output logic                   mem_bad_o,
  output logic [MEM_COUNT_W-1:0] count_o,
  output logic [            3:0] elements_o,
  output logic [            1:0] spare_rows_o,
  output logic [            1:0] spare_ios_o,
  output logic [ MEM_ADDR_W-1:0] row_mask_o,
  output logic [MEM_WIDTH_W-1:0] width_o
);

  // ===========================================================================
  // Logic descriptor
  // ===========================================================================

  desc_w0_t        sel_w0;
  desc_w0_t        beat_w0;
  desc_w1_t        beat_w1;
  desc_w3_t        beat_w3;
  desc_w5_t        beat_w5;
  desc_w6_t        beat_w6;
  logic     [21:0] window_round;

  assign sel_w0  = desc_w0_t'(word0_i);
  assign beat_w0 = desc_w0_t'(word_i);
  assign beat_w1 = desc_w1_t'(word_i);
  assign beat_w3 = desc_w3_t'(word_i);
  assign beat_w5 = desc_w5_t'(word_i);
  assign beat_w6 = desc_w6_t'(word_i);

  always_comb begin
    logic_bad_o = 1'b0;
    unique case (index_i[2:0])
      3'd0: begin
        logic_bad_o = (beat_w0.magic != DESC_MAGIC)
                   || (beat_w0.chain_len == '0)
                   || (beat_w0.chain_len > CHAIN_LEN_W'(MAX_CHAIN_LEN))
                   || (beat_w0.pattern_count == '0)
                   || (beat_w0.pattern_count > PATTERN_W'(MAX_PATTERNS))
                   || (beat_w0.window_exp > WINDOW_EXP_W'(WINDOW_EXP_MAX))
                   || (beat_w0.mask_mode == mask_mode_e'(2'd3))
                   || ((beat_w0.mask_mode == MASK_MEMORY)
                       && ((beat_w0.mask_count == '0)
                           || (beat_w0.mask_count > MASK_COUNT_W'(MASK_DEPTH))));
      end
      3'd1: begin
        logic_bad_o = (beat_w1.reserved != '0)
                   || ((launch_i == LAUNCH_LOS) && (beat_w1.order == CAPTURE_HALF_FULL));
      end
      3'd2:    logic_bad_o = (word_i == '0);
      3'd3: begin
        logic_bad_o = (beat_w3.reserved != '0)
                   || ((mode_i != TOGGLE_PLAIN) && (beat_w3.weight_seed == '0));
      end
      3'd4:    logic_bad_o = (sel_w0.mask_mode == MASK_PRPG) && (word_i == '0);
      3'd5: begin
        logic_bad_o = (sel_w0.reseed && (beat_w5.seed_addr[2:0] != '0))
                   || ((sel_w0.mask_mode == MASK_MEMORY) && (beat_w5.mask_addr[2:0] != '0));
      end
      3'd6:    logic_bad_o = (beat_w6.reserved != '0) || (beat_w6.expect_addr[2:0] != '0);
      default: logic_bad_o = (word_i != '0);
    endcase
  end

  // Stream lengths from word 0
  assign window_round = (22'd1 << beat_w0.window_exp) - 22'd1;
  assign exp_words_o  = (22'(beat_w0.pattern_count) + window_round) >> beat_w0.window_exp;
  assign mask_beats_o = (beat_w0.mask_mode == MASK_MEMORY) ? {beat_w0.mask_count, 2'b00} : '0;

  always_comb begin
    seed_words_o = '0;
    if (beat_w0.reseed) begin
      seed_words_o = (beat_w0.mask_mode == MASK_PRPG) ? {beat_w0.pattern_count, 1'b0}
                                                      : 22'(beat_w0.pattern_count);
    end
  end

  assign seed_addr_o = beat_w5.seed_addr;
  assign mask_addr_o = beat_w5.mask_addr;
  assign exp_addr_o  = beat_w6.expect_addr;

  // ===========================================================================
  // Memory descriptor
  // ===========================================================================

  mdesc_w0_t                        mem_w0;
  mdesc_march_t                     mem_march;
  mdesc_entry_t                     mem_entry;
  lhs_repair_t                      mem_prior;
  logic         [              3:0] mem_elem_base;
  logic         [MEM_ADDR_BITS_W:0] mem_row_bits;

  assign mem_w0 = mdesc_w0_t'(word_i);
  assign mem_march = mdesc_march_t'(word_i);
  assign mem_entry = mdesc_entry_t'(word_i);
  assign mem_prior = lhs_repair_t'(word_i[REPAIR_W-1:0]);
  assign mem_elem_base = index_i[1] ? 4'd4 : 4'd0;
  assign mem_row_bits  = {1'b0, mem_entry.addr_bits} - (MEM_ADDR_BITS_W + 1)'(mem_entry.col_mux_log2);

  // Word 0, words 1 and 2 (elements), word 3, then entry words 0 and 1 at
  // even and odd indices
  always_comb begin
    mem_bad_o = 1'b0;
    if (index_i == '0) begin
      mem_bad_o = (mem_w0.magic != MDESC_MAGIC)
               || (mem_w0.count == '0)
               || (mem_w0.count > MEM_COUNT_W'(MEM_MAX))
               || (mem_w0.elements == '0)
               || (mem_w0.elements > 4'(MARCH_MAX))
               || (mem_w0.backgrounds == '0)
               || (mem_w0.reserved != '0) || mem_w0.reserved_b || (mem_w0.reserved_c != '0);
    end else if (index_i < DESC_IDX_W'(MDESC_HEADER_WORDS - 1)) begin
      for (int i = 0; i < 4; i++) begin
        if ((mem_elem_base + 4'(i)) < elements_i) begin
          if ((mem_march.elem[i].count == '0)
              || (mem_march.elem[i].count > MARCH_OP_IDX_W'(MARCH_OPS_MAX))) begin
            mem_bad_o = 1'b1;
          end
          for (int j = 0; j < MARCH_OPS_MAX; j++) begin
            if ((MARCH_OP_IDX_W'(j) >= mem_march.elem[i].count)
                && (mem_march.elem[i].op[j] != '0)) begin
              mem_bad_o = 1'b1;
            end
          end
        end else if (mem_march.elem[i] != '0) begin
          mem_bad_o = 1'b1;
        end
      end
    end else if (index_i == DESC_IDX_W'(MDESC_HEADER_WORDS - 1)) begin
      mem_bad_o = (word_i != '0);
    end else if (!index_i[0]) begin
      mem_bad_o = (mem_entry.addr_bits == '0)
               || (mem_entry.addr_bits > MEM_ADDR_BITS_W'(MEM_ADDR_W))
               || (mem_entry.width == '0)
               || (mem_entry.width > MEM_WIDTH_W'(MEM_DATA_W))
               || (MEM_ADDR_BITS_W'(mem_entry.col_mux_log2) > mem_entry.addr_bits)
               || (mem_entry.spare_rows > 2'(MEM_SPARES_MAX))
               || (mem_entry.spare_ios > 2'(MEM_SPARES_MAX))
               || (mem_entry.latency == '0)
               || (mem_entry.latency > MEM_LAT_W'(MEM_LAT_MAX))
               || (mem_entry.reserved != '0) || (mem_entry.reserved_b != '0)
               || (mem_entry.reserved_c != '0) || (mem_entry.reserved_d != '0)
               || mem_entry.reserved_e || (mem_entry.reserved_f != '0)
               || (mem_entry.reserved_g != '0);
    end else begin
      mem_bad_o = (word_i[63:REPAIR_W] != '0);
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (mem_prior.row[n].valid) begin
          if ((2'(n) >= spare_rows_i) || ((mem_prior.row[n].row & row_mask_i) != '0)) begin
            mem_bad_o = 1'b1;
          end
        end else if (mem_prior.row[n].row != '0) begin
          mem_bad_o = 1'b1;
        end
        if (mem_prior.io[n].valid) begin
          if ((2'(n) >= spare_ios_i) || (MEM_WIDTH_W'(mem_prior.io[n].bit_index) >= width_i)) begin
            mem_bad_o = 1'b1;
          end
        end else if (mem_prior.io[n].bit_index != '0) begin
          mem_bad_o = 1'b1;
        end
      end

      // Two valid entries on one row or one bit
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        for (int m = n + 1; m < MEM_SPARES_MAX; m++) begin
          if (mem_prior.row[n].valid && mem_prior.row[m].valid
              && (mem_prior.row[n].row == mem_prior.row[m].row)) begin
            mem_bad_o = 1'b1;
          end
          if (mem_prior.io[n].valid && mem_prior.io[m].valid
              && (mem_prior.io[n].bit_index == mem_prior.io[m].bit_index)) begin
            mem_bad_o = 1'b1;
          end
        end
      end
    end
  end

  // Rows of a memory are 2^(ADDR_BITS - COL_MUX_LOG2), so a row outside them
  // has a bit set in this mask.
  assign count_o      = mem_w0.count;
  assign elements_o   = mem_w0.elements;
  assign spare_rows_o = mem_entry.spare_rows;
  assign spare_ios_o  = mem_entry.spare_ios;
  assign row_mask_o   = MEM_ADDR_W'({MEM_ADDR_W{1'b1}} << mem_row_bits);
  assign width_o      = mem_entry.width;

  // The repair enable, the address order and the memory id are the engine's
  logic unused_mem_fields;
  assign unused_mem_fields = ^{mem_w0.repair, mem_w0.order, mem_entry.id};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic entry_word0;

  assign entry_word0 = (index_i >= DESC_IDX_W'(MDESC_HEADER_WORDS)) && !index_i[0];

  `LHS_ASSERT(a_row_bits,
              (entry_word0 && !mem_bad_o) |-> (mem_row_bits <= (MEM_ADDR_BITS_W + 1)'(MEM_ADDR_W)),
              clk_i, rst_ni)
  `LHS_ASSERT(a_width_range, (entry_word0 && !mem_bad_o) |-> (width_o != '0), clk_i, rst_ni)
  `LHS_ASSERT(a_count_range, ((index_i == '0) && !mem_bad_o) |-> (count_o != '0), clk_i, rst_ni)

endmodule

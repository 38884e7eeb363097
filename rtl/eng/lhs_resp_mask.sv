// =============================================================================
// lhs_resp_mask.sv
// Per-unload X-mask from memory or mask PRPG
// =============================================================================

`include "lhs_assert.svh"

module lhs_resp_mask
  import lhs_pkg::*;
  import lhs_tables_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input lhs_eng_cfg_t cfg_i,
  input logic         load_i,

  // Prepare the mask of the next unload
  input logic prepare_i,

  // Mask seed of the next reseeded pattern
  input logic [PRPG_W-1:0] mask_seed_i,
  input logic              mask_seed_load_i,

  // MASK beats from the link
  input logic        wr_valid_i,
  input logic [63:0] wr_data_i,

  output logic [NUM_CHAINS-1:0] mask_o
);

  localparam int unsigned BEAT_W = 2;

  logic reseeded;

  assign reseeded = cfg_i.reseed && (cfg_i.mask_mode == MASK_PRPG);

  // ===========================================================================
  // Mask memory writes
  // ===========================================================================

  // The macro has no write mask, so the four beats of an entry gather in the
  // assembly register and the entry is written in the cycle after the fourth.
  logic [     BEAT_W-1:0] beat_q;
  logic [MASK_ADDR_W-1:0] wr_entry_q;
  logic [ NUM_CHAINS-1:0] assembly_q;
  logic                   wr_pending_q;
  logic [MASK_ADDR_W-1:0] wr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      wr_entry_q   <= '0;
      assembly_q   <= '0;
      wr_pending_q <= 1'b0;
      wr_addr_q    <= '0;
    end else begin
      wr_pending_q <= 1'b0;
      if (load_i) begin
        beat_q     <= '0;
        wr_entry_q <= '0;
      end else if (wr_valid_i) begin
        assembly_q[beat_q*64+:64] <= wr_data_i;
        beat_q                    <= beat_q + 1'b1;
        if (beat_q == BEAT_W'(MASK_BEATS - 1)) begin
          wr_pending_q <= 1'b1;
          wr_addr_q    <= wr_entry_q;
          wr_entry_q   <= wr_entry_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Preparation
  // ===========================================================================

  logic                    prep_q;
  logic                    seed_valid_q;
  logic                    issue;
  logic                    read_q;
  logic [ MASK_ADDR_W-1:0] rd_entry_q;
  logic [MASK_COUNT_W-1:0] rd_next;
  logic [      PRPG_W-1:0] mprpg_q;
  logic [      PRPG_W-1:0] mprpg_next;
  logic [  NUM_CHAINS-1:0] expanded;
  logic [  NUM_CHAINS-1:0] rdata;
  logic [  NUM_CHAINS-1:0] mask_q;

  // A memory read yields to a pending write; a reseeded PRPG waits for its seed
  assign issue   = prep_q && !wr_pending_q && (!reseeded || seed_valid_q);

  assign rd_next = MASK_COUNT_W'(rd_entry_q) + 1'b1;

  for (genvar i = 0; i < PRPG_W; i++) begin : g_mprpg
    if (MASK_PRPG_INJ_MASK[i]) begin : g_inject
      assign mprpg_next[i] = mprpg_q[(i+1)%PRPG_W] ^ mprpg_q[MASK_PRPG_INJ_SRC[i]];
    end else begin : g_shift
      assign mprpg_next[i] = mprpg_q[(i+1)%PRPG_W];
    end
  end

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_expand
    assign expanded[c] = mprpg_q[MASK_TAP_A[c]] && mprpg_q[MASK_TAP_B[c]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q       <= 1'b0;
      seed_valid_q <= 1'b0;
      read_q       <= 1'b0;
      rd_entry_q   <= '0;
      mprpg_q      <= '0;
    end else begin
      read_q <= issue && (cfg_i.mask_mode == MASK_MEMORY);

      if (load_i) begin
        prep_q       <= 1'b0;
        seed_valid_q <= 1'b0;
        rd_entry_q   <= '0;
        mprpg_q      <= cfg_i.mask_seed;
      end else begin
        if (prepare_i) begin
          prep_q <= 1'b1;
        end else if (issue) begin
          prep_q <= 1'b0;
        end

        if (mask_seed_load_i && reseeded) begin
          mprpg_q      <= mask_seed_i;
          seed_valid_q <= 1'b1;
        end else if (issue) begin
          seed_valid_q <= 1'b0;
          if (!reseeded) begin
            mprpg_q <= mprpg_next;
          end
        end

        if (issue) begin
          rd_entry_q <= (rd_next >= cfg_i.mask_count) ? '0 : rd_next[MASK_ADDR_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Mask memory
  // ===========================================================================

  logic ram_read;

  assign ram_read = issue && (cfg_i.mask_mode == MASK_MEMORY);

  lhs_ram_sp #(
    .DEPTH(MASK_DEPTH),
    .WIDTH(NUM_CHAINS)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (wr_pending_q || ram_read),
    .we_i   (wr_pending_q),
    .addr_i (wr_pending_q ? wr_addr_q : rd_entry_q),
    .wdata_i(assembly_q),
    .rdata_o(rdata)
  );

  // ===========================================================================
  // Mask register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (load_i) begin
      mask_q <= '0;
    end else if (read_q) begin
      mask_q <= rdata;
    end else if (issue && (cfg_i.mask_mode != MASK_MEMORY)) begin
      mask_q <= (cfg_i.mask_mode == MASK_PRPG) ? expanded : '0;
    end
  end

  assign mask_o = mask_q;

  // ===========================================================================
  // Configuration fields used elsewhere
  // ===========================================================================

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.weight_seed, cfg_i.prpg_seed, cfg_i.dead_after, cfg_i.dead_before,
                        cfg_i.order, cfg_i.flush, cfg_i.window_exp, cfg_i.pattern_count,
                        cfg_i.chain_len, cfg_i.mode, cfg_i.launch};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_seed_consumed, mask_seed_load_i && reseeded |-> !seed_valid_q || issue, clk_i,
              rst_ni)
  `LHS_ASSERT(a_prepare_once, prepare_i |-> !prep_q, clk_i, rst_ni)
  `LHS_ASSERT(a_no_write_after_start, wr_valid_i |-> !prep_q, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN(a_mask_known, mask_q, clk_i, rst_ni)

endmodule

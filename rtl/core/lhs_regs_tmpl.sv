// =============================================================================
// lhs_regs_tmpl.sv
// Periodic command templates and timer periods
// =============================================================================

`include "lhs_assert.svh"

module lhs_regs_tmpl
  import lhs_pkg::*;
  import lhs_regs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Write at the staged word address
  input  logic        wr_i,
  input  logic [ 9:0] wr_word_i,
  input  logic [31:0] wr_data_i,
  input  logic [31:0] wr_mask_i,
  output logic        template_bad_o,

  // Reads at the live partition index
  input  logic [ 4:0] rd_part_i,
  output logic [31:0] template_cmd_read_o,
  output logic [31:0] template_addr_read_o,
  output logic [31:0] period_read_o,

  // To the command queue
  output lhs_cmd_t [NUM_PART-1:0]       template_cmd_o,
  output logic     [NUM_PART-1:0][31:0] period_o,
  output logic     [NUM_PART-1:0]       period_wr_o
);

  // ===========================================================================
  // Templates and periods
  // ===========================================================================

  logic [NUM_PART-1:0]            tmpl_kind_q;
  logic [NUM_PART-1:0]            tmpl_launch_q;
  logic [NUM_PART-1:0][      1:0] tmpl_mode_q;
  logic [NUM_PART-1:0][DIV_W-1:0] tmpl_div_q;
  logic [NUM_PART-1:0][     31:6] tmpl_addr_q;
  logic [NUM_PART-1:0][     31:0] period_q;
  logic [         4:0]            wr_part;

  assign wr_part = wr_word_i[4:0];

  for (genvar p = 0; p < NUM_PART; p++) begin : g_template
    assign template_cmd_o[p].kind       = sess_kind_e'(tmpl_kind_q[p]);
    assign template_cmd_o[p].launch     = launch_e'(tmpl_launch_q[p]);
    assign template_cmd_o[p].desc_addr  = {tmpl_addr_q[p], 6'd0};
    assign template_cmd_o[p].target_div = tmpl_div_q[p];
    assign template_cmd_o[p].mode       = toggle_mode_e'(tmpl_mode_q[p]);
    assign template_cmd_o[p].part       = PART_W'(p);
  end

  // ===========================================================================
  // Per-partition selects
  // ===========================================================================

  function automatic logic [31:0] template_word(
      input logic kind, input logic launch, input logic [1:0] mode, input logic [DIV_W-1:0] div);
    return {11'd0, div, 2'd0, launch, kind, 2'd0, mode, 8'd0};
  endfunction

  // Written out so no index passes entry 23, at the live index for reads and
  // at the staged index for the byte-lane merges
  logic [31:0] wr_template_cmd;
  logic [31:0] wr_template_addr;
  logic [31:0] wr_period;

  always_comb begin
    template_cmd_read_o  = '0;
    template_addr_read_o = '0;
    period_read_o        = '0;
    wr_template_cmd      = '0;
    wr_template_addr     = '0;
    wr_period            = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (rd_part_i == 5'(p)) begin
        template_cmd_read_o =
            template_word(tmpl_kind_q[p], tmpl_launch_q[p], tmpl_mode_q[p], tmpl_div_q[p]);
        template_addr_read_o = {tmpl_addr_q[p], 6'd0};
        period_read_o = period_q[p];
      end
      if (wr_part == 5'(p)) begin
        wr_template_cmd =
            template_word(tmpl_kind_q[p], tmpl_launch_q[p], tmpl_mode_q[p], tmpl_div_q[p]);
        wr_template_addr = {tmpl_addr_q[p], 6'd0};
        wr_period = period_q[p];
      end
    end
  end

  // ===========================================================================
  // Write check and writes
  // ===========================================================================

  logic [     31:0] template_merged;
  logic [     31:0] template_addr_merged;
  logic [DIV_W-1:0] template_div;

  assign template_merged = lane_merge(wr_template_cmd, wr_data_i, wr_mask_i);
  assign template_addr_merged = lane_merge(wr_template_addr, wr_data_i, wr_mask_i);
  assign template_div = template_merged[20:16];
  assign template_bad_o = (template_div < DIV_W'(DIV_MIN)) || (template_div > DIV_W'(DIV_MAX));

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      period_wr_o[p] = wr_i && (wr_word_i[9:5] == BLOCK_PERIOD) && (wr_part == 5'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmpl_kind_q   <= '0;
      tmpl_launch_q <= '0;
      tmpl_mode_q   <= '0;
      tmpl_div_q    <= {NUM_PART{TEMPLATE_DIV_RESET}};
      tmpl_addr_q   <= '0;
      period_q      <= '0;
    end else if (wr_i) begin
      for (int p = 0; p < NUM_PART; p++) begin
        if (wr_part == 5'(p)) begin
          if (wr_word_i[9:5] == BLOCK_TEMPLATE_CMD) begin
            // A memory template keeps LAUNCH at 0 so that it merges with memory commands
            tmpl_kind_q[p]   <= template_merged[12];
            tmpl_launch_q[p] <= template_merged[13] && !template_merged[12];
            tmpl_mode_q[p]   <= template_merged[9:8];
            tmpl_div_q[p]    <= template_div;
          end
          if (wr_word_i[9:5] == BLOCK_TEMPLATE_ADDR) begin
            tmpl_addr_q[p] <= template_addr_merged[31:6];
          end
          if (wr_word_i[9:5] == BLOCK_PERIOD) begin
            period_q[p] <= lane_merge(wr_period, wr_data_i, wr_mask_i);
          end
        end
      end
    end
  end

  assign period_o = period_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_template_div_range,
              !(wr_i && (wr_word_i[9:5] == BLOCK_TEMPLATE_CMD)) || !template_bad_o, clk_i, rst_ni)

  // Unused bits
  logic unused_bits;
  assign unused_bits = ^{template_merged[31:21], template_merged[15:14], template_merged[11:10],
                         template_merged[7:0],
                         template_addr_merged[5:0]};

endmodule

// =============================================================================
// lhs_regs_irq.sv
// Sticky interrupt and fault causes with enables
// =============================================================================

`include "lhs_assert.svh"

module lhs_regs_irq
  import lhs_regs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Hardware events
  input logic [  IRQ_W-1:0] irq_set_i,
  input logic [FAULT_W-1:0] fault_set_i,

  // Register writes at the execution edge
  input logic        irq_status_wr_i,
  input logic        irq_enable_wr_i,
  input logic        fault_status_wr_i,
  input logic        fault_enable_wr_i,
  input logic [31:0] wr_data_i,
  input logic [31:0] wr_mask_i,

  output logic [  IRQ_W-1:0] irq_status_o,
  output logic [  IRQ_W-1:0] irq_enable_o,
  output logic [FAULT_W-1:0] fault_status_o,
  output logic [FAULT_W-1:0] fault_enable_o,
  output logic               irq_o,
  output logic               fault_o
);

  // ===========================================================================
  // Status and enables
  // ===========================================================================

  logic [  IRQ_W-1:0] irq_status_q;
  logic [  IRQ_W-1:0] irq_enable_q;
  logic [FAULT_W-1:0] fault_status_q;
  logic [FAULT_W-1:0] fault_enable_q;
  logic [  IRQ_W-1:0] irq_clear;
  logic [FAULT_W-1:0] fault_clear;
  logic [       31:0] wr_bits;
  logic               irq_q;
  logic               fault_q;

  assign wr_bits     = wr_data_i & wr_mask_i;
  assign irq_clear   = irq_status_wr_i ? wr_bits[IRQ_W-1:0] : '0;
  assign fault_clear = fault_status_wr_i ? wr_bits[FAULT_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      fault_status_q <= '0;
      fault_enable_q <= FAULT_EN_RESET;
      irq_q          <= 1'b0;
      fault_q        <= 1'b0;
    end else begin
      // Sticky status, where a set wins over a clear in the same cycle
      irq_status_q   <= (irq_status_q & ~irq_clear) | irq_set_i;
      fault_status_q <= (fault_status_q & ~fault_clear) | fault_set_i;

      if (irq_enable_wr_i) begin
        irq_enable_q <= IRQ_W'(lane_merge(32'(irq_enable_q), wr_data_i, wr_mask_i));
      end
      if (fault_enable_wr_i) begin
        fault_enable_q <= FAULT_W'(lane_merge(32'(fault_enable_q), wr_data_i, wr_mask_i));
      end

      irq_q   <= |(irq_status_q & irq_enable_q);
      fault_q <= |(fault_status_q & fault_enable_q);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign irq_status_o   = irq_status_q;
  assign irq_enable_o   = irq_enable_q;
  assign fault_status_o = fault_status_q;
  assign fault_enable_o = fault_enable_q;
  assign irq_o          = irq_q;
  assign fault_o        = fault_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_one_write, $onehot0({irq_status_wr_i, irq_enable_wr_i, fault_status_wr_i,
                                     fault_enable_wr_i}), clk_i, rst_ni)
  `LHS_COVER(c_set_and_clear, |(irq_set_i & irq_clear), clk_i, rst_ni)

  // Unused bits
  logic unused_bits;
  assign unused_bits = ^wr_bits[31:IRQ_W];

endmodule

// =============================================================================
// lhs_mem_port.sv
// Gated memory and repair ports of the partition
// =============================================================================

`include "lhs_assert.svh"

module lhs_mem_port
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic por_ni,

  // Scan permission of the partition sequencer, and the abort of the test
  input logic gate_i,
  input logic stop_i,

  // Memory BIST unit, from its registers
  input logic                  mem_en_i,
  input logic [ MEM_IDX_W-1:0] mem_id_i,
  input logic [MEM_ADDR_W-1:0] mem_addr_i,
  input logic                  mem_we_i,
  input logic                  mem_re_i,
  input logic [MEM_DATA_W-1:0] mem_wdata_i,
  input logic                  rep_we_i,
  input logic [ MEM_IDX_W-1:0] rep_id_i,
  input logic [  REPAIR_W-1:0] rep_data_i,

  // Partition
  output logic                  mem_en_o,
  output logic [ MEM_IDX_W-1:0] mem_id_o,
  output logic [MEM_ADDR_W-1:0] mem_addr_o,
  output logic                  mem_we_o,
  output logic                  mem_re_o,
  output logic [MEM_DATA_W-1:0] mem_wdata_o,
  output logic                  rep_we_o,
  output logic [ MEM_IDX_W-1:0] rep_id_o,
  output logic [  REPAIR_W-1:0] rep_data_o
);

  // ===========================================================================
  // Repair registers
  // ===========================================================================

  // The partition's repair registers must never see a torn write, so these
  // flops are cleared only by the power-on reset. The engine reset clears
  // their inputs instead, which ends a write at the next edge.
  //
  // This stage lags the unit's registers by one cycle, while an abort drops
  // mem_en_i at the edge after the stop. A write that the unit presents in
  // the cycle of the stop is therefore dropped whole, so that no repair write
  // reaches the partition without mem_en_o.
  logic                 rep_we_q;
  logic [MEM_IDX_W-1:0] rep_id_q;
  logic [ REPAIR_W-1:0] rep_data_q;
  logic                 rep_pass;

  assign rep_pass = rst_ni && !stop_i;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      rep_we_q   <= 1'b0;
      rep_id_q   <= '0;
      rep_data_q <= '0;
    end else begin
      rep_we_q   <= rep_we_i && rep_pass;
      rep_id_q   <= rep_id_i & {MEM_IDX_W{rep_pass}};
      rep_data_q <= rep_data_i & {REPAIR_W{rep_pass}};
    end
  end

  // ===========================================================================
  // Sequencer gate
  // ===========================================================================

  // The gate follows scan enable: permission and the acknowledge, both from
  // flops, so every output is a flop gated at the pin
  assign mem_en_o    = mem_en_i & gate_i;
  assign mem_id_o    = mem_id_i & {MEM_IDX_W{gate_i}};
  assign mem_addr_o  = mem_addr_i & {MEM_ADDR_W{gate_i}};
  assign mem_we_o    = mem_we_i & gate_i;
  assign mem_re_o    = mem_re_i & gate_i;
  assign mem_wdata_o = mem_wdata_i & {MEM_DATA_W{gate_i}};
  assign rep_we_o    = rep_we_q & gate_i;
  assign rep_id_o    = rep_id_q & {MEM_IDX_W{gate_i}};
  assign rep_data_o  = rep_data_q & {REPAIR_W{gate_i}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic mem_op;

  assign mem_op = mem_we_o || mem_re_o;

  // Memory port
  `LHS_ASSERT(a_one_operation, !(mem_we_o && mem_re_o), clk_i, rst_ni)
  `LHS_ASSERT(
      a_idle_when_disabled,
      !mem_en_o |-> !mem_op && (mem_id_o == '0) && (mem_addr_o == '0) && (mem_wdata_o == '0),
      clk_i, rst_ni)
  `LHS_ASSERT(a_zero_without_operation, !mem_op |-> (mem_addr_o == '0) && (mem_wdata_o == '0),
              clk_i, rst_ni)
  `LHS_ASSERT(a_id_stable_between_operations, mem_op && $past(mem_op) |-> $stable(mem_id_o), clk_i,
              rst_ni)

  // Repair port. A write under way when the engine reset strikes ends at
  // the next edge without mem_en_o.
  `LHS_ASSERT(a_repair_alone, rep_we_o |-> mem_en_o && !mem_op, clk_i, rst_ni)
  `LHS_ASSERT(a_repair_zero_between, !rep_we_o |-> (rep_id_o == '0) && (rep_data_o == '0), clk_i,
              por_ni)
  `LHS_ASSERT(a_repair_reset_ends, !rst_ni |=> !rep_we_q && (rep_id_q == '0) && (rep_data_q == '0),
              clk_i, por_ni)

endmodule

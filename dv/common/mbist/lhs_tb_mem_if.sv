// =============================================================================
// lhs_tb_mem_if.sv
// Memory BIST and repair port of one partition
// =============================================================================

interface lhs_tb_mem_if
  import lhs_pkg::*;
(
  input logic clk_i
);
  timeunit 1ps;
  timeprecision 1ps;

  // Memory port
  logic                  mem_en_o;
  logic [MEM_IDX_W-1:0]  mem_id_o;
  logic [MEM_ADDR_W-1:0] mem_addr_o;
  logic                  mem_we_o;
  logic                  mem_re_o;
  logic [MEM_DATA_W-1:0] mem_wdata_o;
  logic [MEM_DATA_W-1:0] mem_rdata_i;

  // Repair port
  logic                  rep_we_o;
  logic [MEM_IDX_W-1:0]  rep_id_o;
  logic [REPAIR_W-1:0]   rep_data_o;

  // Partition sequencing and resets, as the partition sees them.
  // part_reset_o, part_por_ni and part_rst_ni may be left unconnected, which
  // the collar reads as inactive.
  logic                  quiesce_req_o;
  logic                  quiesce_ack_i;
  logic                  clamp_o;
  logic                  part_reset_o;
  logic                  part_por_ni;
  logic                  part_rst_ni;
endinterface

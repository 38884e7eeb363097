// =============================================================================
// lhs_top.sv
// Central controller, 24 partition engines and their links
// =============================================================================

`include "lhs_assert.svh"

module lhs_top
  import lhs_pkg::*;
(
  // Central clock and reset
  input logic clk_i,
  input logic rst_ni,
  input logic test_en_i,

  // APB4 slave
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [             2:0] pprot_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // AXI4 manager, write address
  output logic [  AXI_ID_W-1:0] axi_awid_o,
  output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  output logic [           7:0] axi_awlen_o,
  output logic [           2:0] axi_awsize_o,
  output logic [           1:0] axi_awburst_o,
  output logic [           3:0] axi_awcache_o,
  output logic [           2:0] axi_awprot_o,
  output logic                  axi_awvalid_o,
  input  logic                  axi_awready_i,

  // AXI4 manager, write data
  output logic [AXI_DATA_W-1:0] axi_wdata_o,
  output logic [AXI_STRB_W-1:0] axi_wstrb_o,
  output logic                  axi_wlast_o,
  output logic                  axi_wvalid_o,
  input  logic                  axi_wready_i,

  // AXI4 manager, write response
  input  logic [AXI_ID_W-1:0] axi_bid_i,
  input  logic [         1:0] axi_bresp_i,
  input  logic                axi_bvalid_i,
  output logic                axi_bready_o,

  // AXI4 manager, read address
  output logic [  AXI_ID_W-1:0] axi_arid_o,
  output logic [AXI_ADDR_W-1:0] axi_araddr_o,
  output logic [           7:0] axi_arlen_o,
  output logic [           2:0] axi_arsize_o,
  output logic [           1:0] axi_arburst_o,
  output logic [           3:0] axi_arcache_o,
  output logic [           2:0] axi_arprot_o,
  output logic                  axi_arvalid_o,
  input  logic                  axi_arready_i,

  // AXI4 manager, read data
  input  logic [  AXI_ID_W-1:0] axi_rid_i,
  input  logic [AXI_DATA_W-1:0] axi_rdata_i,
  input  logic [           1:0] axi_rresp_i,
  input  logic                  axi_rlast_i,
  input  logic                  axi_rvalid_i,
  output logic                  axi_rready_o,

  // Power controller budget handshake
  input  logic               pwr_req_i,
  input  logic [LEVEL_W-1:0] pwr_level_i,
  output logic               pwr_ack_o,

  // RAS reports, interrupt and fault
  output logic     ras_valid_o,
  input  logic     ras_ready_i,
  output lhs_ras_t ras_data_o,
  output logic     irq_o,
  output logic     fault_o,

  // IEEE 1149.1 TAP
  input  logic tck_i,
  input  logic trst_ni,
  input  logic tms_i,
  input  logic tdi_i,
  output logic tdo_o,
  output logic tdo_en_o,

  // Partition clocks and resets
  input logic [NUM_PART-1:0] part_clk_i,
  input logic [NUM_PART-1:0] part_rst_ni,
  input logic [NUM_PART-1:0] part_por_ni,

  // Partition sequencing
  output logic [NUM_PART-1:0] quiesce_req_o,
  input  logic [NUM_PART-1:0] quiesce_ack_i,
  output logic [NUM_PART-1:0] clamp_o,
  output logic [NUM_PART-1:0] part_reset_o,

  // Scan and capture
  output logic [NUM_PART-1:0]                 scan_en_o,
  output logic [NUM_PART-1:0][NUM_GROUPS-1:0] shift_en_o,
  output logic [NUM_PART-1:0]                 capture_full_o,
  output logic [NUM_PART-1:0]                 capture_half_o,
  output logic [NUM_PART-1:0][NUM_CHAINS-1:0] chain_in_o,
  input  logic [NUM_PART-1:0][NUM_CHAINS-1:0] chain_out_i,

  // Memory BIST
  output logic [NUM_PART-1:0]                 mem_en_o,
  output logic [NUM_PART-1:0][ MEM_IDX_W-1:0] mem_id_o,
  output logic [NUM_PART-1:0][MEM_ADDR_W-1:0] mem_addr_o,
  output logic [NUM_PART-1:0]                 mem_we_o,
  output logic [NUM_PART-1:0]                 mem_re_o,
  output logic [NUM_PART-1:0][MEM_DATA_W-1:0] mem_wdata_o,
  input  logic [NUM_PART-1:0][MEM_DATA_W-1:0] mem_rdata_i,

  // Soft repair
  output logic [NUM_PART-1:0]                rep_we_o,
  output logic [NUM_PART-1:0][MEM_IDX_W-1:0] rep_id_o,
  output logic [NUM_PART-1:0][ REPAIR_W-1:0] rep_data_o
);

  // ===========================================================================
  // Links and debug segments
  // ===========================================================================

  link_fwd_t    [NUM_PART-1:0] down_fwd;
  link_bwd_t    [NUM_PART-1:0] down_bwd;
  link_fwd_t    [NUM_PART-1:0] up_fwd;
  link_bwd_t    [NUM_PART-1:0] up_bwd;
  lhs_dbg_req_t [NUM_PART-1:0] dbg_req;
  logic         [NUM_PART-1:0] dbg_tdo;

  // ===========================================================================
  // Central controller
  // ===========================================================================

  lhs_core u_core (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .test_en_i    (test_en_i),
    .paddr_i      (paddr_i),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .pprot_i      (pprot_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pready_o     (pready_o),
    .prdata_o     (prdata_o),
    .pslverr_o    (pslverr_o),
    .axi_awid_o   (axi_awid_o),
    .axi_awaddr_o (axi_awaddr_o),
    .axi_awlen_o  (axi_awlen_o),
    .axi_awsize_o (axi_awsize_o),
    .axi_awburst_o(axi_awburst_o),
    .axi_awcache_o(axi_awcache_o),
    .axi_awprot_o (axi_awprot_o),
    .axi_awvalid_o(axi_awvalid_o),
    .axi_awready_i(axi_awready_i),
    .axi_wdata_o  (axi_wdata_o),
    .axi_wstrb_o  (axi_wstrb_o),
    .axi_wlast_o  (axi_wlast_o),
    .axi_wvalid_o (axi_wvalid_o),
    .axi_wready_i (axi_wready_i),
    .axi_bid_i    (axi_bid_i),
    .axi_bresp_i  (axi_bresp_i),
    .axi_bvalid_i (axi_bvalid_i),
    .axi_bready_o (axi_bready_o),
    .axi_arid_o   (axi_arid_o),
    .axi_araddr_o (axi_araddr_o),
    .axi_arlen_o  (axi_arlen_o),
    .axi_arsize_o (axi_arsize_o),
    .axi_arburst_o(axi_arburst_o),
    .axi_arcache_o(axi_arcache_o),
    .axi_arprot_o (axi_arprot_o),
    .axi_arvalid_o(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_rid_i    (axi_rid_i),
    .axi_rdata_i  (axi_rdata_i),
    .axi_rresp_i  (axi_rresp_i),
    .axi_rlast_i  (axi_rlast_i),
    .axi_rvalid_i (axi_rvalid_i),
    .axi_rready_o (axi_rready_o),
    .pwr_req_i    (pwr_req_i),
    .pwr_level_i  (pwr_level_i),
    .pwr_ack_o    (pwr_ack_o),
    .ras_valid_o  (ras_valid_o),
    .ras_ready_i  (ras_ready_i),
    .ras_data_o   (ras_data_o),
    .irq_o        (irq_o),
    .fault_o      (fault_o),
    .tck_i        (tck_i),
    .trst_ni      (trst_ni),
    .tms_i        (tms_i),
    .tdi_i        (tdi_i),
    .tdo_o        (tdo_o),
    .tdo_en_o     (tdo_en_o),
    .down_fwd_o   (down_fwd),
    .down_bwd_i   (down_bwd),
    .up_fwd_i     (up_fwd),
    .up_bwd_o     (up_bwd),
    .dbg_req_o    (dbg_req),
    .dbg_tdo_i    (dbg_tdo)
  );

  // ===========================================================================
  // Partition engines
  // ===========================================================================

  for (genvar p = 0; p < NUM_PART; p++) begin : g_eng
    lhs_eng #(
      .PART(p)
    ) u_eng (
      .clk_i         (part_clk_i[p]),
      .rst_ni        (part_rst_ni[p]),
      .por_ni        (part_por_ni[p]),
      .test_en_i     (test_en_i),
      .down_fwd_i    (down_fwd[p]),
      .down_bwd_o    (down_bwd[p]),
      .up_fwd_o      (up_fwd[p]),
      .up_bwd_i      (up_bwd[p]),
      .tck_i         (tck_i),
      .trst_ni       (trst_ni),
      .dbg_req_i     (dbg_req[p]),
      .dbg_tdo_o     (dbg_tdo[p]),
      .quiesce_req_o (quiesce_req_o[p]),
      .quiesce_ack_i (quiesce_ack_i[p]),
      .clamp_o       (clamp_o[p]),
      .part_reset_o  (part_reset_o[p]),
      .scan_en_o     (scan_en_o[p]),
      .shift_en_o    (shift_en_o[p]),
      .capture_full_o(capture_full_o[p]),
      .capture_half_o(capture_half_o[p]),
      .chain_in_o    (chain_in_o[p]),
      .chain_out_i   (chain_out_i[p]),
      .mem_en_o      (mem_en_o[p]),
      .mem_id_o      (mem_id_o[p]),
      .mem_addr_o    (mem_addr_o[p]),
      .mem_we_o      (mem_we_o[p]),
      .mem_re_o      (mem_re_o[p]),
      .mem_wdata_o   (mem_wdata_o[p]),
      .mem_rdata_i   (mem_rdata_i[p]),
      .rep_we_o      (rep_we_o[p]),
      .rep_id_o      (rep_id_o[p]),
      .rep_data_o    (rep_data_o[p])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Partition pins, from the power-on reset of each partition
  for (genvar p = 0; p < NUM_PART; p++) begin : g_part_check
    logic scan_active;
    logic mem_active;
    logic rep_active;

    assign scan_active = scan_en_o[p] || (|shift_en_o[p]) || capture_full_o[p] || capture_half_o[p];
    assign mem_active = mem_en_o[p] || mem_we_o[p] || mem_re_o[p] || (|mem_id_o[p])
                     || (|mem_addr_o[p]) || (|mem_wdata_o[p]);
    assign rep_active = rep_we_o[p] || (|rep_id_o[p]) || (|rep_data_o[p]);

    `LHS_ASSERT(a_scan_isolated, scan_active |-> quiesce_req_o[p] && clamp_o[p] && !part_reset_o[p],
                part_clk_i[p], part_por_ni[p])
    `LHS_ASSERT(a_scan_not_in_reset, !part_rst_ni[p] |-> !scan_active, part_clk_i[p],
                part_por_ni[p])
    `LHS_ASSERT(a_shift_with_scan_en, (|shift_en_o[p]) |-> scan_en_o[p], part_clk_i[p],
                part_por_ni[p])
    `LHS_ASSERT(a_mem_isolated,
                mem_active || rep_active |-> quiesce_req_o[p] && clamp_o[p] && !part_reset_o[p],
                part_clk_i[p], part_por_ni[p])
    `LHS_ASSERT(a_mem_not_in_reset, !part_rst_ni[p] |-> !mem_active, part_clk_i[p], part_por_ni[p])
    `LHS_ASSERT(a_mem_one_operation, !(mem_we_o[p] && mem_re_o[p]), part_clk_i[p], part_por_ni[p])
    `LHS_ASSERT(a_mem_zero_when_disabled, !mem_en_o[p] |-> !mem_active, part_clk_i[p],
                part_por_ni[p])
    `LHS_ASSERT(a_reset_clamped, part_reset_o[p] |-> clamp_o[p], part_clk_i[p], part_por_ni[p])
    `LHS_ASSERT(a_clamp_quiesced, clamp_o[p] |-> quiesce_req_o[p], part_clk_i[p], part_por_ni[p])
  end

  // Central ports
  `LHS_ASSERT(a_pready_one_cycle, pready_o |=> !pready_o, clk_i, rst_ni)
  `LHS_ASSERT(a_error_reads_zero, pready_o && pslverr_o |-> (prdata_o == '0), clk_i, rst_ni)
  `LHS_ASSERT(a_ras_held, ras_valid_o && !ras_ready_i |=> ras_valid_o && $stable(ras_data_o),
              clk_i, rst_ni)
  `LHS_ASSERT_KNOWN(a_irq_known, {irq_o, fault_o, pwr_ack_o}, clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_dma.sv
// AXI4 manager for test programs and result records
// =============================================================================

`include "lhs_assert.svh"

module lhs_dma
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // AXI4 write address
  output logic [  AXI_ID_W-1:0] axi_awid_o,
  output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  output logic [           7:0] axi_awlen_o,
  output logic [           2:0] axi_awsize_o,
  output logic [           1:0] axi_awburst_o,
  output logic [           3:0] axi_awcache_o,
  output logic [           2:0] axi_awprot_o,
  output logic                  axi_awvalid_o,
  input  logic                  axi_awready_i,

  // AXI4 write data
  output logic [AXI_DATA_W-1:0] axi_wdata_o,
  output logic [AXI_STRB_W-1:0] axi_wstrb_o,
  output logic                  axi_wlast_o,
  output logic                  axi_wvalid_o,
  input  logic                  axi_wready_i,

  // AXI4 write response
  input  logic [AXI_ID_W-1:0] axi_bid_i,
  input  logic [         1:0] axi_bresp_i,
  input  logic                axi_bvalid_i,
  output logic                axi_bready_o,

  // AXI4 read address
  output logic [  AXI_ID_W-1:0] axi_arid_o,
  output logic [AXI_ADDR_W-1:0] axi_araddr_o,
  output logic [           7:0] axi_arlen_o,
  output logic [           2:0] axi_arsize_o,
  output logic [           1:0] axi_arburst_o,
  output logic [           3:0] axi_arcache_o,
  output logic [           2:0] axi_arprot_o,
  output logic                  axi_arvalid_o,
  input  logic                  axi_arready_i,

  // AXI4 read data
  input  logic [  AXI_ID_W-1:0] axi_rid_i,
  input  logic [AXI_DATA_W-1:0] axi_rdata_i,
  input  logic [           1:0] axi_rresp_i,
  input  logic                  axi_rlast_i,
  input  logic                  axi_rvalid_i,
  output logic                  axi_rready_o,

  // Descriptor fetch
  input  logic                  desc_req_i,
  input  logic [    PART_W-1:0] desc_req_part_i,
  input  logic [AXI_ADDR_W-1:0] desc_req_addr_i,
  input  logic [DESC_IDX_W-1:0] desc_req_len_i,
  input  logic [DESC_IDX_W-1:0] desc_req_first_i,
  input  logic                  desc_req_hold_i,
  output logic                  desc_req_ready_o,
  output logic                  desc_valid_o,
  output logic [    PART_W-1:0] desc_part_o,
  output logic [          63:0] desc_word_o,
  output logic [DESC_IDX_W-1:0] desc_index_o,
  output logic                  desc_err_o,
  input  logic [  NUM_PART-1:0] desc_room_i,

  // Session streams
  input logic                    stream_start_i,
  input logic [      PART_W-1:0] stream_part_i,
  input logic [       TAG_W-1:0] stream_tag_i,
  input logic [  AXI_ADDR_W-1:0] stream_seed_addr_i,
  input logic [     WORDS_W-1:0] stream_seed_words_i,
  input logic [  AXI_ADDR_W-1:0] stream_mask_addr_i,
  input logic [MASK_BEATS_W-1:0] stream_mask_beats_i,
  input logic [  AXI_ADDR_W-1:0] stream_exp_addr_i,
  input logic [     WORDS_W-1:0] stream_exp_words_i,
  input logic                    stream_stop_i,
  input logic [      PART_W-1:0] stream_stop_part_i,

  // Stream words to the links
  output logic                    data_valid_o,
  output logic     [  PART_W-1:0] data_part_o,
  output lhs_msg_t                data_msg_o,
  input  logic     [NUM_PART-1:0] data_room_i,
  output logic     [NUM_PART-1:0] mask_done_o,

  // Credits returned by the engines
  input logic              seed_credit_i,
  input logic              exp_credit_i,
  input logic [PART_W-1:0] credit_part_i,
  input logic [      15:0] credit_count_i,

  // Read status
  output logic                read_err_o,
  output logic [  PART_W-1:0] read_err_part_o,
  output logic [NUM_PART-1:0] reads_idle_o,

  // Record writes
  input  logic                       wr_req_valid_i,
  input  logic [     AXI_ADDR_W-1:0] wr_req_addr_i,
  input  logic [RECORD_BEATS*64-1:0] wr_req_data_i,
  output logic                       wr_req_ready_o,
  output logic                       wr_resp_valid_o,
  output logic                       wr_resp_err_o
);

  // ===========================================================================
  // Read requests
  // ===========================================================================

  logic                      alloc;
  logic      [   SLOT_W-1:0] alloc_slot;
  dma_slot_t                 alloc_info;
  logic      [NUM_SLOTS-1:0] slot_valid;
  dma_slot_t [NUM_SLOTS-1:0] slot_info;
  logic                      desc_pending;
  logic      [   PART_W-1:0] desc_pending_part;
  logic      [ NUM_PART-1:0] stream_active;
  logic      [ NUM_PART-1:0] mask_open;
  logic      [ NUM_PART-1:0] read_err_hot;

  lhs_dma_rd u_rd (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .desc_req_i         (desc_req_i),
    .desc_req_part_i    (desc_req_part_i),
    .desc_req_addr_i    (desc_req_addr_i),
    .desc_req_len_i     (desc_req_len_i),
    .desc_req_first_i   (desc_req_first_i),
    .desc_req_hold_i    (desc_req_hold_i),
    .desc_req_ready_o   (desc_req_ready_o),
    .stream_start_i     (stream_start_i),
    .stream_part_i      (stream_part_i),
    .stream_tag_i       (stream_tag_i),
    .stream_seed_addr_i (stream_seed_addr_i),
    .stream_seed_words_i(stream_seed_words_i),
    .stream_mask_addr_i (stream_mask_addr_i),
    .stream_mask_beats_i(stream_mask_beats_i),
    .stream_exp_addr_i  (stream_exp_addr_i),
    .stream_exp_words_i (stream_exp_words_i),
    .stream_stop_i      (stream_stop_i),
    .stream_stop_part_i (stream_stop_part_i),
    .seed_credit_i      (seed_credit_i),
    .exp_credit_i       (exp_credit_i),
    .credit_part_i      (credit_part_i),
    .credit_count_i     (credit_count_i),
    .fail_i             (read_err_hot),
    .slot_free_i        (~slot_valid),
    .alloc_o            (alloc),
    .alloc_slot_o       (alloc_slot),
    .alloc_info_o       (alloc_info),
    .axi_arid_o         (axi_arid_o),
    .axi_araddr_o       (axi_araddr_o),
    .axi_arlen_o        (axi_arlen_o),
    .axi_arsize_o       (axi_arsize_o),
    .axi_arburst_o      (axi_arburst_o),
    .axi_arcache_o      (axi_arcache_o),
    .axi_arprot_o       (axi_arprot_o),
    .axi_arvalid_o      (axi_arvalid_o),
    .axi_arready_i      (axi_arready_i),
    .desc_pending_o     (desc_pending),
    .desc_pending_part_o(desc_pending_part),
    .active_o           (stream_active),
    .mask_open_o        (mask_open)
  );

  // ===========================================================================
  // Read buffer
  // ===========================================================================

  lhs_dma_buf u_buf (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_i           (alloc),
    .alloc_slot_i      (alloc_slot),
    .alloc_info_i      (alloc_info),
    .slot_valid_o      (slot_valid),
    .slot_info_o       (slot_info),
    .axi_rid_i         (axi_rid_i),
    .axi_rdata_i       (axi_rdata_i),
    .axi_rresp_i       (axi_rresp_i),
    .axi_rlast_i       (axi_rlast_i),
    .axi_rvalid_i      (axi_rvalid_i),
    .axi_rready_o      (axi_rready_o),
    .stream_stop_i     (stream_stop_i),
    .stream_stop_part_i(stream_stop_part_i),
    .desc_valid_o      (desc_valid_o),
    .desc_part_o       (desc_part_o),
    .desc_word_o       (desc_word_o),
    .desc_index_o      (desc_index_o),
    .desc_err_o        (desc_err_o),
    .desc_room_i       (desc_room_i),
    .data_valid_o      (data_valid_o),
    .data_part_o       (data_part_o),
    .data_msg_o        (data_msg_o),
    .data_room_i       (data_room_i),
    .read_err_o        (read_err_o),
    .read_err_part_o   (read_err_part_o),
    .read_err_hot_o    (read_err_hot)
  );

  // ===========================================================================
  // Per-partition read status
  // ===========================================================================

  // A partition is busy from the cycle its descriptor request is taken until
  // its last slot is released, so reads_idle_o never shows a gap.
  logic [NUM_PART-1:0] busy_d;
  logic [NUM_PART-1:0] mask_busy;
  logic [NUM_PART-1:0] reads_busy_q;
  logic [NUM_PART-1:0] mask_done_q;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      busy_d[p]    = (desc_req_i && desc_req_ready_o && (desc_req_part_i == PART_W'(p))) ||
                     (desc_pending && (desc_pending_part == PART_W'(p))) ||
                     (alloc && (alloc_info.part == PART_W'(p)));
      mask_busy[p] = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_valid[s] && (slot_info[s].part == PART_W'(p))) begin
          busy_d[p] = 1'b1;
          if (slot_info[s].kind == RD_MASK) begin
            mask_busy[p] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_busy_q <= '0;
      mask_done_q  <= '0;
    end else begin
      reads_busy_q <= busy_d;
      mask_done_q  <= stream_active & ~mask_open & ~mask_busy;
    end
  end

  assign reads_idle_o = ~reads_busy_q;
  assign mask_done_o  = mask_done_q;

  // ===========================================================================
  // Record writes
  // ===========================================================================

  lhs_dma_wr u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_req_valid_i (wr_req_valid_i),
    .wr_req_addr_i  (wr_req_addr_i),
    .wr_req_data_i  (wr_req_data_i),
    .wr_req_ready_o (wr_req_ready_o),
    .wr_resp_valid_o(wr_resp_valid_o),
    .wr_resp_err_o  (wr_resp_err_o),
    .axi_awid_o     (axi_awid_o),
    .axi_awaddr_o   (axi_awaddr_o),
    .axi_awlen_o    (axi_awlen_o),
    .axi_awsize_o   (axi_awsize_o),
    .axi_awburst_o  (axi_awburst_o),
    .axi_awcache_o  (axi_awcache_o),
    .axi_awprot_o   (axi_awprot_o),
    .axi_awvalid_o  (axi_awvalid_o),
    .axi_awready_i  (axi_awready_i),
    .axi_wdata_o    (axi_wdata_o),
    .axi_wstrb_o    (axi_wstrb_o),
    .axi_wlast_o    (axi_wlast_o),
    .axi_wvalid_o   (axi_wvalid_o),
    .axi_wready_i   (axi_wready_i),
    .axi_bid_i      (axi_bid_i),
    .axi_bresp_i    (axi_bresp_i),
    .axi_bvalid_i   (axi_bvalid_i),
    .axi_bready_o   (axi_bready_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_desc_req_part, !desc_req_i || (desc_req_part_i < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_stream_part, !stream_start_i || (stream_part_i < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(
      a_no_read_after_error,
      !(alloc && read_err_o && (alloc_info.part == read_err_part_o) && (alloc_info.kind != RD_DESC)),
      clk_i, rst_ni)
  `LHS_ASSERT(a_credit_part,
              !(seed_credit_i || exp_credit_i) || (credit_part_i < PART_W'(NUM_PART)), clk_i,
              rst_ni)

endmodule

// =============================================================================
// lhs_dma_wr.sv
// Record write bursts on the AXI write channels
// =============================================================================

`include "lhs_assert.svh"

module lhs_dma_wr
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Record write requests
  input  logic                       wr_req_valid_i,
  input  logic [     AXI_ADDR_W-1:0] wr_req_addr_i,
  input  logic [RECORD_BEATS*64-1:0] wr_req_data_i,
  output logic                       wr_req_ready_o,
  output logic                       wr_resp_valid_o,
  output logic                       wr_resp_err_o,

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
  output logic                axi_bready_o
);

  localparam int unsigned OUTST_W = 4;

  // ===========================================================================
  // Address and data of the burst in progress
  // ===========================================================================

  logic                       aw_valid_q;
  logic [     AXI_ADDR_W-1:0] aw_addr_q;
  logic                       w_valid_q;
  logic [                1:0] w_beat_q;
  logic [RECORD_BEATS*64-1:0] w_data_q;
  logic                       take;

  // A new record is taken once both the address and the last beat of the
  // previous one have gone, while its response may still be outstanding.
  assign wr_req_ready_o = !aw_valid_q && !w_valid_q;
  assign take           = wr_req_valid_i && wr_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      w_valid_q  <= 1'b0;
      w_beat_q   <= '0;
    end else begin
      if (take) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= wr_req_addr_i;
        w_valid_q  <= 1'b1;
        w_beat_q   <= '0;
      end else begin
        if (axi_awready_i) begin
          aw_valid_q <= 1'b0;
        end
        if (w_valid_q && axi_wready_i) begin
          w_beat_q <= w_beat_q + 2'd1;
          if (w_beat_q == 2'(RECORD_BEATS - 1)) begin
            w_valid_q <= 1'b0;
          end
        end
      end
    end
  end

  // Beat 0 is the lowest word, so the record shifts down one word per beat
  always_ff @(posedge clk_i) begin
    if (take) begin
      w_data_q <= wr_req_data_i;
    end else if (w_valid_q && axi_wready_i) begin
      w_data_q <= {64'd0, w_data_q[RECORD_BEATS*64-1:64]};
    end
  end

  assign axi_awid_o    = '0;
  assign axi_awaddr_o  = aw_addr_q;
  assign axi_awlen_o   = 8'(RECORD_BEATS - 1);
  assign axi_awsize_o  = AXI_SIZE_8B;
  assign axi_awburst_o = AXI_BURST_INCR;
  assign axi_awcache_o = AXI_CACHE_VALUE;
  assign axi_awprot_o  = AXI_PROT_VALUE;
  assign axi_awvalid_o = aw_valid_q;

  assign axi_wdata_o   = w_data_q[AXI_DATA_W-1:0];
  assign axi_wstrb_o   = '1;
  assign axi_wlast_o   = (w_beat_q == 2'(RECORD_BEATS - 1));
  assign axi_wvalid_o  = w_valid_q;

  // ===========================================================================
  // Write response
  // ===========================================================================

  logic bready_q;
  logic b_done;

  assign b_done = axi_bvalid_i && bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q        <= 1'b0;
      wr_resp_valid_o <= 1'b0;
      wr_resp_err_o   <= 1'b0;
    end else begin
      bready_q        <= 1'b1;
      wr_resp_valid_o <= b_done;
      wr_resp_err_o   <= axi_bresp_i[1];
    end
  end

  assign axi_bready_o = bready_q;

  // SLVERR and DECERR are handled alike, EXOKAY as OKAY
  logic unused_bresp_bit;
  assign unused_bresp_bit = axi_bresp_i[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_aw_stable, (axi_awvalid_o && !axi_awready_i) |=> (axi_awvalid_o && $stable
                           (axi_awaddr_o)), clk_i, rst_ni)
  `LHS_ASSERT(a_w_stable, (axi_wvalid_o && !axi_wready_i) |=> (axi_wvalid_o && $stable(axi_wdata_o)
                          && $stable(axi_wlast_o)), clk_i, rst_ni)
  `LHS_ASSERT(a_aw_aligned, !axi_awvalid_o || (axi_awaddr_o[4:0] == 5'd0), clk_i, rst_ni)
  `LHS_ASSERT(a_b_id, !b_done || (axi_bid_i == '0), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Bursts whose address has gone and whose response has not come back
  logic [OUTST_W-1:0] outst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outst_q <= '0;
    end else begin
      outst_q <= outst_q + OUTST_W'(aw_valid_q && axi_awready_i) - OUTST_W'(b_done);
    end
  end

  `LHS_ASSERT(a_b_expected, !b_done || (outst_q != '0), clk_i, rst_ni)
  `LHS_ASSERT(a_outst_bound, outst_q != '1, clk_i, rst_ni)
`endif

endmodule

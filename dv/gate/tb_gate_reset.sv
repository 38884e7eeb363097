// =============================================================================
// tb_gate_reset.sv
// Netlists of lhs_core and lhs_eng leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

  import lhs_pkg::*;

  localparam realtime CLK_HALF  = 1.6665ns;
  localparam realtime PART_HALF = 0.8335ns;
  localparam realtime TCK_HALF  = 10ns;
  localparam int      RESET_CYCLES = 20;
  localparam int      SETTLE_CYCLES = 40;
  localparam int      CHECK_CYCLES = 200;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic clk;
  logic part_clk;
  logic tck;
  logic rst_n;
  logic part_rst_n;
  logic por_n;
  logic trst_n;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = !clk;
  end

  initial begin
    part_clk = 1'b0;
    #0.3ns;
    forever #PART_HALF part_clk = !part_clk;
  end

  initial begin
    tck = 1'b0;
    forever #TCK_HALF tck = !tck;
  end

  // ===========================================================================
  // Central controller
  // ===========================================================================

  logic [APB_ADDR_W-1:0]       paddr;
  logic [APB_DATA_W-1:0]       pwdata;
  logic                        pready;
  logic [APB_DATA_W-1:0]       prdata;
  logic                        pslverr;
  logic [AXI_ID_W-1:0]         awid;
  logic [AXI_ADDR_W-1:0]       awaddr;
  logic [7:0]                  awlen;
  logic [2:0]                  awsize;
  logic [1:0]                  awburst;
  logic [3:0]                  awcache;
  logic [2:0]                  awprot;
  logic                        awvalid;
  logic [AXI_DATA_W-1:0]       wdata;
  logic [AXI_STRB_W-1:0]       wstrb;
  logic                        wlast;
  logic                        wvalid;
  logic                        bready;
  logic [AXI_ID_W-1:0]         arid;
  logic [AXI_ADDR_W-1:0]       araddr;
  logic [7:0]                  arlen;
  logic [2:0]                  arsize;
  logic [1:0]                  arburst;
  logic [3:0]                  arcache;
  logic [2:0]                  arprot;
  logic                        arvalid;
  logic                        rready;
  logic                        pwr_ack;
  logic                        ras_valid;
  lhs_ras_t                    ras_data;
  logic                        irq;
  logic                        fault;
  logic                        tdo;
  logic                        tdo_en;
  link_fwd_t    [NUM_PART-1:0] down_fwd;
  link_bwd_t    [NUM_PART-1:0] down_bwd;
  link_fwd_t    [NUM_PART-1:0] up_fwd;
  link_bwd_t    [NUM_PART-1:0] up_bwd;
  lhs_dbg_req_t [NUM_PART-1:0] dbg_req;
  logic         [NUM_PART-1:0] dbg_tdo;

  assign paddr  = '0;
  assign pwdata = '0;

  lhs_core u_core (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .test_en_i     (1'b0),
    .paddr_i       (paddr),
    .psel_i        (1'b0),
    .penable_i     (1'b0),
    .pwrite_i      (1'b0),
    .pprot_i       (3'd0),
    .pwdata_i      (pwdata),
    .pstrb_i       (4'd0),
    .pready_o      (pready),
    .prdata_o      (prdata),
    .pslverr_o     (pslverr),
    .axi_awid_o    (awid),
    .axi_awaddr_o  (awaddr),
    .axi_awlen_o   (awlen),
    .axi_awsize_o  (awsize),
    .axi_awburst_o (awburst),
    .axi_awcache_o (awcache),
    .axi_awprot_o  (awprot),
    .axi_awvalid_o (awvalid),
    .axi_awready_i (1'b1),
    .axi_wdata_o   (wdata),
    .axi_wstrb_o   (wstrb),
    .axi_wlast_o   (wlast),
    .axi_wvalid_o  (wvalid),
    .axi_wready_i  (1'b1),
    .axi_bid_i     ('0),
    .axi_bresp_i   (2'd0),
    .axi_bvalid_i  (1'b0),
    .axi_bready_o  (bready),
    .axi_arid_o    (arid),
    .axi_araddr_o  (araddr),
    .axi_arlen_o   (arlen),
    .axi_arsize_o  (arsize),
    .axi_arburst_o (arburst),
    .axi_arcache_o (arcache),
    .axi_arprot_o  (arprot),
    .axi_arvalid_o (arvalid),
    .axi_arready_i (1'b1),
    .axi_rid_i     ('0),
    .axi_rdata_i   ('0),
    .axi_rresp_i   (2'd0),
    .axi_rlast_i   (1'b0),
    .axi_rvalid_i  (1'b0),
    .axi_rready_o  (rready),
    .pwr_req_i     (1'b0),
    .pwr_level_i   ('0),
    .pwr_ack_o     (pwr_ack),
    .ras_valid_o   (ras_valid),
    .ras_ready_i   (1'b1),
    .ras_data_o    (ras_data),
    .irq_o         (irq),
    .fault_o       (fault),
    .tck_i         (tck),
    .trst_ni       (trst_n),
    .tms_i         (1'b1),
    .tdi_i         (1'b0),
    .tdo_o         (tdo),
    .tdo_en_o      (tdo_en),
    .down_fwd_o    (down_fwd),
    .down_bwd_i    (down_bwd),
    .up_fwd_i      (up_fwd),
    .up_bwd_o      (up_bwd),
    .dbg_req_o     (dbg_req),
    .dbg_tdo_i     (dbg_tdo)
  );

  // ===========================================================================
  // Engine on link 0
  // ===========================================================================

  // The other links see a far side that is held in reset, which shows its
  // pending and held flags set
  localparam link_ctrl_t HELD_CTRL = '{pending: 1'b1, held: 1'b1, default: '0};

  for (genvar p = 1; p < NUM_PART; p++) begin : g_idle_link
    assign down_bwd[p] = '{ctrl: HELD_CTRL, default: '0};
    assign up_fwd[p]   = '{ctrl: HELD_CTRL, default: '0};
    assign dbg_tdo[p]  = 1'b0;
  end

  logic                  quiesce_req;
  logic                  clamp;
  logic                  part_reset;
  logic                  scan_en;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                  capture_full;
  logic                  capture_half;
  logic [NUM_CHAINS-1:0] chain_in;
  logic [NUM_CHAINS-1:0] chain_out;
  logic                  mem_en;
  logic [ MEM_IDX_W-1:0] mem_id;
  logic [MEM_ADDR_W-1:0] mem_addr;
  logic                  mem_we;
  logic                  mem_re;
  logic [MEM_DATA_W-1:0] mem_wdata;
  logic [MEM_DATA_W-1:0] mem_rdata;
  logic                  rep_we;
  logic [ MEM_IDX_W-1:0] rep_id;
  logic [  REPAIR_W-1:0] rep_data;

  assign chain_out = '0;
  assign mem_rdata = {(MEM_DATA_W / 16) {16'h5A3C}};

  lhs_eng u_eng (
    .clk_i          (part_clk),
    .rst_ni         (part_rst_n),
    .por_ni         (por_n),
    .test_en_i      (1'b0),
    .down_fwd_i     (down_fwd[0]),
    .down_bwd_o     (down_bwd[0]),
    .up_fwd_o       (up_fwd[0]),
    .up_bwd_i       (up_bwd[0]),
    .tck_i          (tck),
    .trst_ni        (trst_n),
    .dbg_req_i      (dbg_req[0]),
    .dbg_tdo_o      (dbg_tdo[0]),
    .quiesce_req_o  (quiesce_req),
    .quiesce_ack_i  (1'b0),
    .clamp_o        (clamp),
    .part_reset_o   (part_reset),
    .scan_en_o      (scan_en),
    .shift_en_o     (shift_en),
    .capture_full_o (capture_full),
    .capture_half_o (capture_half),
    .chain_in_o     (chain_in),
    .chain_out_i    (chain_out),
    .mem_en_o       (mem_en),
    .mem_id_o       (mem_id),
    .mem_addr_o     (mem_addr),
    .mem_we_o       (mem_we),
    .mem_re_o       (mem_re),
    .mem_wdata_o    (mem_wdata),
    .mem_rdata_i    (mem_rdata),
    .rep_we_o       (rep_we),
    .rep_id_o       (rep_id),
    .rep_data_o     (rep_data)
  );

  // ===========================================================================
  // Output checks
  // ===========================================================================

  int unsigned errors;
  int unsigned data_x;

  // A control output must be known in every cycle after reset
  task automatic control(string name, logic [511:0] value, int unsigned width);
    for (int unsigned i = 0; i < width; i++) begin
      if ($isunknown(value[i])) begin
        $error("%s bit %0d is unknown after reset", name, i);
        errors++;
        return;
      end
    end
  endtask

  // A data output may be unknown only while the output that qualifies it is
  // low, and such bits are counted
  task automatic data(string name, logic [511:0] value, int unsigned width, logic qualifier);
    for (int unsigned i = 0; i < width; i++) begin
      if ($isunknown(value[i])) begin
        if (qualifier !== 1'b0) begin
          $error("%s bit %0d is unknown while it is qualified", name, i);
          errors++;
          return;
        end
        data_x++;
      end
    end
  endtask

  task automatic check_outputs();
    // APB, AXI, power controller, RAS and TAP
    control("pready_o", 512'(pready), 1);
    control("pslverr_o", 512'(pslverr), 1);
    data("prdata_o", 512'(prdata), APB_DATA_W, pready);
    control("axi_awvalid_o", 512'(awvalid), 1);
    data("axi_aw fields", 512'({awid, awaddr, awlen, awsize, awburst, awcache, awprot}),
         AXI_ID_W + AXI_ADDR_W + 19, awvalid);
    control("axi_wvalid_o", 512'(wvalid), 1);
    data("axi_w fields", 512'({wdata, wstrb, wlast}), AXI_DATA_W + AXI_STRB_W + 1, wvalid);
    control("axi_bready_o", 512'(bready), 1);
    control("axi_arvalid_o", 512'(arvalid), 1);
    data("axi_ar fields", 512'({arid, araddr, arlen, arsize, arburst, arcache, arprot}),
         AXI_ID_W + AXI_ADDR_W + 19, arvalid);
    control("axi_rready_o", 512'(rready), 1);
    control("pwr_ack_o", 512'(pwr_ack), 1);
    control("ras_valid_o", 512'(ras_valid), 1);
    data("ras_data_o", 512'(ras_data), $bits(lhs_ras_t), ras_valid);
    control("irq_o", 512'(irq), 1);
    control("fault_o", 512'(fault), 1);
    control("tdo_en_o", 512'(tdo_en), 1);
    data("tdo_o", 512'(tdo), 1, tdo_en);

    // Links and debug requests. The FIFO storage is data, read only between
    // the pointers, which are checked.
    for (int p = 0; p < NUM_PART; p++) begin
      control($sformatf("down_fwd_o[%0d] pointer and control", p),
              512'({down_fwd[p].wptr_gray, down_fwd[p].ctrl}), LINK_PTR_W + $bits(link_ctrl_t));
      data($sformatf("down_fwd_o[%0d] storage", p), 512'(down_fwd[p].mem),
           $bits(down_fwd[p].mem), 1'b0);
      control($sformatf("up_bwd_o[%0d]", p), 512'(up_bwd[p]), $bits(link_bwd_t));
      control($sformatf("dbg_req_o[%0d]", p), 512'(dbg_req[p]), $bits(lhs_dbg_req_t));
    end

    // Engine
    control("eng down_bwd_o", 512'(down_bwd[0]), $bits(link_bwd_t));
    control("eng up_fwd_o pointer and control",
            512'({up_fwd[0].wptr_gray, up_fwd[0].ctrl}), LINK_PTR_W + $bits(link_ctrl_t));
    data("eng up_fwd_o storage", 512'(up_fwd[0].mem), $bits(up_fwd[0].mem), 1'b0);
    control("eng dbg_tdo_o", 512'(dbg_tdo[0]), 1);
    control("eng quiesce_req_o", 512'(quiesce_req), 1);
    control("eng clamp_o", 512'(clamp), 1);
    control("eng part_reset_o", 512'(part_reset), 1);
    control("eng scan_en_o", 512'(scan_en), 1);
    control("eng shift_en_o", 512'(shift_en), NUM_GROUPS);
    control("eng capture_full_o", 512'(capture_full), 1);
    control("eng capture_half_o", 512'(capture_half), 1);
    data("eng chain_in_o", 512'(chain_in), NUM_CHAINS, scan_en);

    // Memory BIST and repair ports. The id is meaningful while the memory
    // enable is high, the address and write data only with a read or write.
    control("eng mem_en_o", 512'(mem_en), 1);
    control("eng mem_we_o", 512'(mem_we), 1);
    control("eng mem_re_o", 512'(mem_re), 1);
    data("eng mem_id_o", 512'(mem_id), MEM_IDX_W, mem_en);
    data("eng mem_addr_o", 512'(mem_addr), MEM_ADDR_W, mem_we | mem_re);
    data("eng mem_wdata_o", 512'(mem_wdata), MEM_DATA_W, mem_we | mem_re);
    control("eng rep_we_o", 512'(rep_we), 1);
    data("eng rep_id_o", 512'(rep_id), MEM_IDX_W, rep_we);
    data("eng rep_data_o", 512'(rep_data), REPAIR_W, rep_we);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors     = 0;
    data_x     = 0;
    rst_n      = 1'b0;
    part_rst_n = 1'b0;
    por_n      = 1'b0;
    trst_n     = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n      = 1'b1;
    part_rst_n = 1'b1;
    por_n      = 1'b1;
    trst_n     = 1'b1;

    repeat (SETTLE_CYCLES) @(posedge clk);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      data_x = 0;
      check_outputs();
      if (errors != 0) begin
        break;
      end
    end

    // The links must have come up, so the pointers and requests moved
    if (down_bwd[0].ctrl.pending !== 1'b0 || down_bwd[0].ctrl.held !== 1'b0 ||
        up_bwd[0].ctrl.pending !== 1'b0 || up_bwd[0].ctrl.held !== 1'b0) begin
      $error("link 0 is still in reset after %0d cycles", SETTLE_CYCLES + CHECK_CYCLES);
      errors++;
    end

    $display("gate reset check: %0d errors, %0d unknown bits of unqualified data outputs",
             errors, data_x);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

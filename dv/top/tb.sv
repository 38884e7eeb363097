// =============================================================================
// tb.sv
// Top-level testbench of lhs_top
// =============================================================================

module tb;

  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
  import lhs_tb_pkg::*;

  // The power-target tests build this testbench with their own test package
`ifdef LHS_TARGETS
  import lhs_tgt_pkg::*;

  typedef lhs_tgt_test test_t;
  localparam string DEFAULT_TEST = "cut_latency";
`else
  typedef lhs_test_base test_t;
  localparam string DEFAULT_TEST = "plain_smoke";
`endif

  timeunit 1ps;
  timeprecision 1ps;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  localparam int unsigned CLK_HALF_PS  = 1667;
  localparam int unsigned TCK_HALF_PS  = 10000;
  localparam int unsigned PWR_HALF_PS  = 3571;

  // Clocks, low from time zero
  logic                clk      = 1'b0;
  logic                tck      = 1'b0;
  logic                pwr_clk  = 1'b0;
  logic [NUM_PART-1:0] part_clk = '0;

  initial begin
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  // TCK stops while a debugger drives it over remote bitbang
  bit tck_remote;

  initial begin
    forever begin
      #(TCK_HALF_PS);
      if (!tck_remote) begin
        tck = ~tck;
      end
    end
  end

  initial begin
    #(1234);
    forever #(PWR_HALF_PS) pwr_clk = ~pwr_clk;
  end

  // Partition clocks near 600 MHz, each with its own period and phase. A
  // test may stop the clocks of partitions it does not use, because the
  // simulation time is dominated by the 24 engine clocks.
  //
  // A stopped clock sleeps until its enable changes, then waits for the next
  // half period of its own grid and samples the enable there. The edges are
  // those of a clock that polls the enable every half period, without a time
  // step at each poll. An enable written exactly on a grid point is taken
  // one half period later, as a poll at that point runs before the writer,
  // which wakes on a clock edge of the same time step.
  for (genvar p = 0; p < NUM_PART; p++) begin : g_part_clk
    initial begin
      int unsigned half_ps;
      time         low_at;
      half_ps = 830 + ((p * 7) % 13);
      #(100 + p * 37);
      forever begin
        #(half_ps) part_clk[p] = 1'b1;
        #(half_ps) part_clk[p] = 1'b0;
        low_at = $time;
        while (u_sys_if.part_clk_en[p] !== 1'b1) begin
          @(u_sys_if.part_clk_en[p]);
          #(half_ps - ($time - low_at) % half_ps);
        end
      end
    end
  end

  // ===========================================================================
  // Interfaces
  // ===========================================================================

  lhs_sys_if u_sys_if (
    .clk_i      (clk),
    .tck_i      (tck),
    .part_clk_i (part_clk)
  );

  lhs_apb_if u_apb_if (
    .clk_i  (clk),
    .rst_ni (u_sys_if.rst_n)
  );

  lhs_axi_if u_axi_if (
    .clk_i  (clk),
    .rst_ni (u_sys_if.rst_n)
  );

  lhs_pwr_if u_pwr_if (
    .clk_i   (pwr_clk),
    .clk_c_i (clk)
  );

  lhs_ras_if u_ras_if (
    .clk_i  (clk),
    .rst_ni (u_sys_if.rst_n)
  );

  lhs_tap_if u_tap_if (
    .tck_i (tck)
  );

  logic [NUM_PART-1:0]                 quiesce_req;
  logic [NUM_PART-1:0]                 quiesce_ack;
  logic [NUM_PART-1:0]                 clamp;
  logic [NUM_PART-1:0]                 part_reset;
  logic [NUM_PART-1:0]                 scan_en;
  logic [NUM_PART-1:0][NUM_GROUPS-1:0] shift_en;
  logic [NUM_PART-1:0]                 capture_full;
  logic [NUM_PART-1:0]                 capture_half;
  logic [NUM_PART-1:0][NUM_CHAINS-1:0] chain_in;
  logic [NUM_PART-1:0][NUM_CHAINS-1:0] chain_out;
  logic [NUM_PART-1:0]                 mem_en;
  logic [NUM_PART-1:0][MEM_IDX_W-1:0]  mem_id;
  logic [NUM_PART-1:0][MEM_ADDR_W-1:0] mem_addr;
  logic [NUM_PART-1:0]                 mem_we;
  logic [NUM_PART-1:0]                 mem_re;
  logic [NUM_PART-1:0][MEM_DATA_W-1:0] mem_wdata;
  logic [NUM_PART-1:0][MEM_DATA_W-1:0] mem_rdata;
  logic [NUM_PART-1:0]                 rep_we;
  logic [NUM_PART-1:0][MEM_IDX_W-1:0]  rep_id;
  logic [NUM_PART-1:0][REPAIR_W-1:0]   rep_data;

  for (genvar p = 0; p < NUM_PART; p++) begin : g_part_if
    lhs_part_if u_if (
      .clk_i (part_clk[p])
    );
    lhs_tb_mem_if u_mem_if (
      .clk_i (part_clk[p])
    );
    assign u_mem_if.mem_en_o      = mem_en[p];
    assign u_mem_if.mem_id_o      = mem_id[p];
    assign u_mem_if.mem_addr_o    = mem_addr[p];
    assign u_mem_if.mem_we_o      = mem_we[p];
    assign u_mem_if.mem_re_o      = mem_re[p];
    assign u_mem_if.mem_wdata_o   = mem_wdata[p];
    assign mem_rdata[p]           = u_mem_if.mem_rdata_i;
    assign u_mem_if.rep_we_o      = rep_we[p];
    assign u_mem_if.rep_id_o      = rep_id[p];
    assign u_mem_if.rep_data_o    = rep_data[p];
    assign u_mem_if.quiesce_req_o = quiesce_req[p];
    assign u_mem_if.quiesce_ack_i = quiesce_ack[p];
    assign u_mem_if.clamp_o       = clamp[p];
    assign u_mem_if.part_reset_o  = part_reset[p];
    assign u_mem_if.part_por_ni   = u_sys_if.part_por_n[p];
    assign u_mem_if.part_rst_ni   = u_sys_if.part_rst_n[p];
    assign u_if.mem_en       = mem_en[p];
    assign u_if.mem_we       = mem_we[p];
    assign u_if.mem_re       = mem_re[p];
    assign u_if.rep_we       = rep_we[p];
    assign u_if.rst_n        = u_sys_if.part_rst_n[p];
    assign u_if.por_n        = u_sys_if.part_por_n[p];
    assign u_if.quiesce_req  = quiesce_req[p];
    assign u_if.clamp        = clamp[p];
    assign u_if.part_reset   = part_reset[p];
    assign u_if.scan_en      = scan_en[p];
    assign u_if.shift_en     = shift_en[p];
    assign u_if.capture_full = capture_full[p];
    assign u_if.capture_half = capture_half[p];
    assign u_if.chain_in     = chain_in[p];
    assign quiesce_ack[p]    = u_if.quiesce_ack;
    assign chain_out[p]      = u_if.chain_out;
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  lhs_top u_dut (
    .clk_i          (clk),
    .rst_ni         (u_sys_if.rst_n),
    .test_en_i      (u_sys_if.test_en),
    .paddr_i        (u_apb_if.paddr),
    .psel_i         (u_apb_if.psel),
    .penable_i      (u_apb_if.penable),
    .pwrite_i       (u_apb_if.pwrite),
    .pprot_i        (u_apb_if.pprot),
    .pwdata_i       (u_apb_if.pwdata),
    .pstrb_i        (u_apb_if.pstrb),
    .pready_o       (u_apb_if.pready),
    .prdata_o       (u_apb_if.prdata),
    .pslverr_o      (u_apb_if.pslverr),
    .axi_awid_o     (u_axi_if.awid),
    .axi_awaddr_o   (u_axi_if.awaddr),
    .axi_awlen_o    (u_axi_if.awlen),
    .axi_awsize_o   (u_axi_if.awsize),
    .axi_awburst_o  (u_axi_if.awburst),
    .axi_awcache_o  (u_axi_if.awcache),
    .axi_awprot_o   (u_axi_if.awprot),
    .axi_awvalid_o  (u_axi_if.awvalid),
    .axi_awready_i  (u_axi_if.awready),
    .axi_wdata_o    (u_axi_if.wdata),
    .axi_wstrb_o    (u_axi_if.wstrb),
    .axi_wlast_o    (u_axi_if.wlast),
    .axi_wvalid_o   (u_axi_if.wvalid),
    .axi_wready_i   (u_axi_if.wready),
    .axi_bid_i      (u_axi_if.bid),
    .axi_bresp_i    (u_axi_if.bresp),
    .axi_bvalid_i   (u_axi_if.bvalid),
    .axi_bready_o   (u_axi_if.bready),
    .axi_arid_o     (u_axi_if.arid),
    .axi_araddr_o   (u_axi_if.araddr),
    .axi_arlen_o    (u_axi_if.arlen),
    .axi_arsize_o   (u_axi_if.arsize),
    .axi_arburst_o  (u_axi_if.arburst),
    .axi_arcache_o  (u_axi_if.arcache),
    .axi_arprot_o   (u_axi_if.arprot),
    .axi_arvalid_o  (u_axi_if.arvalid),
    .axi_arready_i  (u_axi_if.arready),
    .axi_rid_i      (u_axi_if.rid),
    .axi_rdata_i    (u_axi_if.rdata),
    .axi_rresp_i    (u_axi_if.rresp),
    .axi_rlast_i    (u_axi_if.rlast),
    .axi_rvalid_i   (u_axi_if.rvalid),
    .axi_rready_o   (u_axi_if.rready),
    .pwr_req_i      (u_pwr_if.req),
    .pwr_level_i    (u_pwr_if.level),
    .pwr_ack_o      (u_pwr_if.ack),
    .ras_valid_o    (u_ras_if.valid),
    .ras_ready_i    (u_ras_if.ready),
    .ras_data_o     (u_ras_if.data),
    .irq_o          (u_ras_if.irq),
    .fault_o        (u_ras_if.fault),
    .tck_i          (tck),
    .trst_ni        (u_tap_if.trst_n),
    .tms_i          (u_tap_if.tms),
    .tdi_i          (u_tap_if.tdi),
    .tdo_o          (u_tap_if.tdo),
    .tdo_en_o       (u_tap_if.tdo_en),
    .part_clk_i     (part_clk),
    .part_rst_ni    (u_sys_if.part_rst_n),
    .part_por_ni    (u_sys_if.part_por_n),
    .quiesce_req_o  (quiesce_req),
    .quiesce_ack_i  (quiesce_ack),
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

`ifndef LHS_TARGETS
  // ===========================================================================
  // Remote bitbang server
  // ===========================================================================

  import "DPI-C" function int rbb_open();
  import "DPI-C" function int rbb_accept(int timeout_ms);
  import "DPI-C" function int rbb_next(int timeout_ms);
  import "DPI-C" function void rbb_send(int value);
  import "DPI-C" function void rbb_close();

  initial begin : p_rbb
    int cmd;
    forever begin
      wait (lhs_rbb_link::open_req);
      lhs_rbb_link::open_req  = 1'b0;
      lhs_rbb_link::port      = rbb_open();
      lhs_rbb_link::listening = 1'b1;
      wait (lhs_rbb_link::serve_req);
      lhs_rbb_link::serve_req = 1'b0;
      lhs_rbb_link::commands  = 0;
      lhs_rbb_link::connected = (lhs_rbb_link::port >= 0) && (rbb_accept(20000) == 0);
      if (lhs_rbb_link::connected) begin
        @(negedge tck);
        tck_remote = 1'b1;
        forever begin
          cmd = rbb_next(20000);
          if (cmd < 0 || cmd == "Q") begin
            break;
          end
          lhs_rbb_link::commands++;
          if (cmd >= "0" && cmd <= "7") begin
            u_tap_if.tms = cmd[1];
            u_tap_if.tdi = cmd[0];
            tck          = cmd[2];
            #(TCK_HALF_PS);
          end else if (cmd == "R") begin
            rbb_send(int'(u_tap_if.tdo === 1'b1));
          end else if (cmd >= "r" && cmd <= "u") begin
            u_tap_if.trst_n = !(cmd == "t" || cmd == "u");
            #(TCK_HALF_PS);
          end
        end
        tck             = 1'b0;
        u_tap_if.trst_n = 1'b1;
        u_tap_if.tms    = 1'b1;
        tck_remote      = 1'b0;
      end
      rbb_close();
      lhs_rbb_link::listening = 1'b0;
      lhs_rbb_link::done      = 1'b1;
    end
  end
`endif

`ifdef VERILATOR
  // ===========================================================================
  // Partition edges of the models
  // ===========================================================================

  // A class thread that waits on a virtual interface is woken by Verilator
  // at every time step, to test for its edge. With 24 partition clocks that
  // costs more than the models' own work, so in Verilator the models take
  // their partition edges from these module processes. Other simulators keep
  // the models' own threads, whose random streams are per thread.
  for (genvar p = 0; p < NUM_PART; p++) begin : g_part_edges
    initial begin
      forever begin
        @(posedge part_clk[p]);
        if (env != null) begin
          env.part_rise(p);
        end
      end
    end

    initial begin
      forever begin
        @(negedge part_clk[p]);
        if (env != null) begin
          env.part_fall(p);
        end
      end
    end

    initial begin
      forever begin
        @(posedge part_clk[p]);
        #1;
        if (env != null) begin
          env.part_settled(p);
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Test
  // ===========================================================================

  lhs_env                   env;
  virtual lhs_part_if       part_vifs[NUM_PART];
  virtual lhs_tb_mem_if     mem_vifs[NUM_PART];

  for (genvar p = 0; p < NUM_PART; p++) begin : g_vif
    initial begin
      part_vifs[p] = g_part_if[p].u_if;
      mem_vifs[p]  = g_part_if[p].u_mem_if;
    end
  end

  initial begin
    string name;
    test_t test;

    if (!$value$plusargs("TEST=%s", name)) begin
      name = DEFAULT_TEST;
    end
    #1;
    env  = new(u_sys_if, u_apb_if, u_axi_if, u_pwr_if, u_ras_if, u_tap_if, part_vifs, mem_vifs);
`ifdef VERILATOR
    env.clocked_from_tb = 1'b1;
`endif
`ifdef LHS_TARGETS
    test = test_t::make(name, env);
`else
    test = (name == "los_model_selftest") ? lhs_los_selftest(name, env) : test_t::create(name, env);
`endif
    if (test == null) begin
      $fatal(1, "unknown test %s", name);
    end
    tb_info($sformatf("test %s", name));
    env.start();
    test.run();
    env.finish(name);
  end

  // The cover points read the RTL hierarchy, which a netlist does not keep
`ifndef LHS_GATE
  `include "lhs_tb_cover.svh"
`endif

endmodule

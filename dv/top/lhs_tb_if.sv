// =============================================================================
// lhs_tb_if.sv
// Testbench interfaces and port protocol checks
// =============================================================================

// =============================================================================
// Clocks and resets
// =============================================================================

interface lhs_sys_if
  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
(
  input logic                clk_i,
  input logic                tck_i,
  input logic [NUM_PART-1:0] part_clk_i
);
  timeunit 1ps;
  timeprecision 1ps;

  // Every reset is asserted from time zero, in scan mode. A simulator that
  // starts from a random state gives every clock a rising edge at time zero,
  // before any reset has acted. Scan mode takes the reset pins straight past
  // the reset synchronizers, so the design's assertions see their resets
  // asserted at that edge. The environment leaves scan mode before the first
  // real clock edge.
  logic                rst_n       = 1'b0;
  logic                trst_n      = 1'b0;
  logic                test_en     = 1'b1;
  logic [NUM_PART-1:0] part_rst_n  = '0;
  logic [NUM_PART-1:0] part_por_n  = '0;
  logic [NUM_PART-1:0] part_clk_en = '1;
endinterface

// =============================================================================
// APB4
// =============================================================================

interface lhs_apb_if
  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);
  timeunit 1ps;
  timeprecision 1ps;

  logic [APB_ADDR_W-1:0]   paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [2:0]              pprot;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;

  // The checks skip the simulator's time-zero edge, which comes before any
  // reset has acted (see lhs_sys_if)
  bit started = 1'b0;
  initial #1 started = 1'b1;

  // rst_ni as sampled at the last clock edge. Read in the active region of an
  // edge, it gives the value sampled at the edge before (REG-2).
  logic                    rst_q;
  always @(posedge clk_i) rst_q <= rst_ni;

  // No completion while the central domain is in reset
  property p_no_ready_in_reset;
    @(posedge clk_i) disable iff (!started) !rst_ni |-> !pready;
  endproperty
  a_no_ready_in_reset: assert property (p_no_ready_in_reset)
    else tb_error("RST-1: pready_o high while rst_ni is low");

  // Answer within a bound, so a hung slave fails the test
  property p_apb_answers;
    @(posedge clk_i) disable iff (!rst_ni)
      (psel && penable && !pready) |-> ##[1:64] (pready || !psel);
  endproperty
  a_apb_answers: assert property (p_apb_answers)
    else tb_error("APB access not answered within 64 cycles");
endinterface

// =============================================================================
// AXI4 manager side
// =============================================================================

interface lhs_axi_if
  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);
  timeunit 1ps;
  timeprecision 1ps;

  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  // The checks skip the simulator's time-zero edge, which comes before any
  // reset has acted (see lhs_sys_if)
  bit started = 1'b0;
  initial #1 started = 1'b1;

  // Valids low in reset
  property p_quiet_in_reset;
    @(posedge clk_i) disable iff (!started)
      !rst_ni |-> !(awvalid || wvalid || arvalid || bready || rready);
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset)
    else tb_error("RST-1: AXI valid or ready high while rst_ni is low");

  // Valid held until ready, payload stable
  property p_ar_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      (arvalid && !arready) |=> (arvalid && $stable({arid, araddr, arlen, arsize, arburst}));
  endproperty
  a_ar_stable: assert property (p_ar_stable)
    else tb_error("AXI AR changed or dropped before arready");

  property p_aw_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      (awvalid && !awready) |=> (awvalid && $stable({awid, awaddr, awlen, awsize, awburst}));
  endproperty
  a_aw_stable: assert property (p_aw_stable)
    else tb_error("AXI AW changed or dropped before awready");

  property p_w_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      (wvalid && !wready) |=> (wvalid && $stable({wdata, wstrb, wlast}));
  endproperty
  a_w_stable: assert property (p_w_stable)
    else tb_error("AXI W changed or dropped before wready");

  // Burst shape
  property p_ar_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      arvalid |-> (arsize == 3'd3 && arburst == AXI_BURST_INCR && arlen < 8'(AXI_MAX_BURST)
                   && ((araddr & 32'hfff) + ((32'(arlen) + 1) << 3) <= 32'h1000)
                   && araddr[2:0] == 3'b000);
  endproperty
  a_ar_shape: assert property (p_ar_shape)
    else tb_error("AXI read burst shape: size, type, length or 4 KB crossing");

  property p_aw_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      awvalid |-> (awsize == 3'd3 && awburst == AXI_BURST_INCR && awid == '0
                   && ((awaddr & 32'hfff) + ((32'(awlen) + 1) << 3) <= 32'h1000)
                   && awaddr[2:0] == 3'b000);
  endproperty
  a_aw_shape: assert property (p_aw_shape)
    else tb_error("AXI write burst shape: size, type, ID or 4 KB crossing");

  // MEM-18, section 6.7: fixed attributes
  property p_ar_attr;
    @(posedge clk_i) disable iff (!rst_ni)
      arvalid |-> (arcache == 4'b0010 && arprot == 3'b010);
  endproperty
  a_ar_attr: assert property (p_ar_attr)
    else tb_error("MEM: ARCACHE or ARPROT not as specified");

  property p_aw_attr;
    @(posedge clk_i) disable iff (!rst_ni)
      awvalid |-> (awcache == 4'b0010 && awprot == 3'b010 && awlen == 8'd3 && awaddr[4:0] == 5'h0);
  endproperty
  a_aw_attr: assert property (p_aw_attr)
    else tb_error("MEM-18: record write not a 32-byte aligned 4-beat burst with the specified attributes");

  property p_w_strb;
    @(posedge clk_i) disable iff (!rst_ni) wvalid |-> wstrb == 8'hff;
  endproperty
  a_w_strb: assert property (p_w_strb)
    else tb_error("MEM: WSTRB not 0xFF");

  // MEM-8, MEM-18: RREADY and BREADY high once out of reset. The exact first
  // cycle is measured by the reset tests, so this check starts three edges
  // after the release, when the reset synchronizer is certainly through.
  property p_ready_high;
    @(posedge clk_i) (rst_ni && $past(rst_ni) && $past(rst_ni, 2) && $past(rst_ni, 3))
      |-> (rready && bready);
  endproperty
  a_ready_high: assert property (p_ready_high)
    else tb_error("MEM-8: RREADY or BREADY low after reset");

  // The R channel is never stalled
  property p_r_not_stalled;
    @(posedge clk_i) disable iff (!rst_ni) rvalid |-> rready;
  endproperty
  a_r_not_stalled: assert property (p_r_not_stalled)
    else tb_error("AXI rready low while rvalid is high");
endinterface

// =============================================================================
// Power controller, RAS and interrupts
// =============================================================================

interface lhs_pwr_if
  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
(
  input logic clk_i,
  input logic clk_c_i
);
  timeunit 1ps;
  timeprecision 1ps;

  logic               req;
  logic [LEVEL_W-1:0] level;
  logic               ack;
endinterface

interface lhs_ras_if
  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);
  timeunit 1ps;
  timeprecision 1ps;

  logic     valid;
  logic     ready;
  lhs_ras_t data;
  logic     irq;
  logic     fault;

  // The checks skip the simulator's time-zero edge, which comes before any
  // reset has acted (see lhs_sys_if)
  bit started = 1'b0;
  initial #1 started = 1'b1;

  property p_ras_quiet_in_reset;
    @(posedge clk_i) disable iff (!started) !rst_ni |-> !(valid || irq || fault);
  endproperty
  a_ras_quiet_in_reset: assert property (p_ras_quiet_in_reset)
    else tb_error("RST-1: ras_valid_o, irq_o or fault_o high while rst_ni is low");

  property p_ras_held;
    @(posedge clk_i) disable iff (!rst_ni)
      (valid && !ready) |=> (valid && $stable(data));
  endproperty
  a_ras_held: assert property (p_ras_held)
    else tb_error("RAS report dropped or changed before ras_ready_i");
endinterface

// =============================================================================
// TAP
// =============================================================================

interface lhs_tap_if
  import lhs_tb_log_pkg::*;
(
  input logic tck_i
);
  timeunit 1ps;
  timeprecision 1ps;

  logic trst_n = 1'b0;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
endinterface

// =============================================================================
// One partition
// =============================================================================

interface lhs_part_if
  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
(
  input logic clk_i
);
  timeunit 1ps;
  timeprecision 1ps;

  logic                  rst_n;
  logic                  por_n;
  logic                  quiesce_req;
  logic                  quiesce_ack;
  logic                  clamp;
  logic                  part_reset;
  logic                  scan_en;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                  capture_full;
  logic                  capture_half;
  logic [NUM_CHAINS-1:0] chain_in;
  logic [NUM_CHAINS-1:0] chain_out;

  // Memory and repair port controls, copied from the collar's interface
  logic                  mem_en;
  logic                  mem_we;
  logic                  mem_re;
  logic                  rep_we;

  // The checks skip the simulator's time-zero edge, which comes before any
  // reset has acted (see lhs_sys_if)
  bit started = 1'b0;
  initial #1 started = 1'b1;

  // Scan only while quiesced and clamped
  property p_scan_isolated;
    @(posedge clk_i) disable iff (!started) (scan_en || capture_full || capture_half)
      |-> (quiesce_req && quiesce_ack && clamp && !part_reset);
  endproperty
  a_scan_isolated: assert property (p_scan_isolated)
    else tb_error("PAR-3: scan or capture enable while the partition is not quiesced and clamped");

  // PAR-14: never scan enable with a capture enable
  property p_no_scan_capture;
    @(posedge clk_i) disable iff (!started) !(scan_en && (capture_full || capture_half));
  endproperty
  a_no_scan_capture: assert property (p_no_scan_capture)
    else tb_error("PAR-14: scan enable high together with a capture enable");

  // Shift enables only inside a shift period
  property p_shift_in_period;
    @(posedge clk_i) disable iff (!started) (|shift_en) |-> scan_en;
  endproperty
  a_shift_in_period: assert property (p_shift_in_period)
    else tb_error("PAR: shift enable high while scan enable is low");

  // Engine or power-on reset drops every enable
  property p_quiet_in_reset;
    @(posedge clk_i) disable iff (!started)
      (!rst_n || !por_n) |-> !(scan_en || (|shift_en) || capture_full || capture_half);
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset)
    else tb_error("PAR-8: scan or clock enable high while the engine is in reset");

  // Sequencer order: clamp after the acknowledge, release in reverse order
  property p_clamp_after_ack;
    @(posedge clk_i) disable iff (!por_n) $rose(clamp) |-> (quiesce_req && (quiesce_ack || part_reset));
  endproperty
  a_clamp_after_ack: assert property (p_clamp_after_ack)
    else tb_error("PAR-3: clamp raised without quiesce request and acknowledge");

  property p_unclamp_before_unquiesce;
    @(posedge clk_i) disable iff (!por_n) $fell(quiesce_req) |-> !clamp;
  endproperty
  a_unclamp_before_unquiesce: assert property (p_unclamp_before_unquiesce)
    else tb_error("PAR-5: quiesce request dropped while the clamp is on");

  property p_unreset_before_unclamp;
    @(posedge clk_i) disable iff (!por_n) $fell(clamp) |-> (!part_reset && !scan_en);
  endproperty
  a_unreset_before_unclamp: assert property (p_unreset_before_unclamp)
    else tb_error("PAR-5: clamp dropped while reset or scan enable is high");

  // MBS-4: memory and repair outputs only while quiesced and clamped
  property p_mem_isolated;
    @(posedge clk_i) disable iff (!started) (mem_en || mem_we || mem_re || rep_we)
      |-> (quiesce_req && quiesce_ack && clamp && !part_reset);
  endproperty
  a_mem_isolated: assert property (p_mem_isolated)
    else tb_error("MBS-4: memory or repair output while the partition is not quiesced and clamped");

  // MBS-1: never a write and a read together, no operation without mem_en_o
  property p_mem_one_op;
    @(posedge clk_i) disable iff (!started) !(mem_we && mem_re) && ((mem_we || mem_re) -> mem_en);
  endproperty
  a_mem_one_op: assert property (p_mem_one_op)
    else tb_error("MBS-1: write and read together, or an operation with mem_en_o low");

  // MBS-3: a repair write stands alone, inside mem_en_o. An engine reset
  // drops mem_en_o at once but ends a repair write only at the next edge.
  property p_rep_alone;
    @(posedge clk_i) disable iff (!started || !rst_n) rep_we |-> (mem_en && !mem_we && !mem_re);
  endproperty
  a_rep_alone: assert property (p_rep_alone)
    else tb_error("MBS-3: repair write with an operation or with mem_en_o low");

  // MBS-4: an engine reset drops the memory port at once
  property p_mem_quiet_in_reset;
    @(posedge clk_i) disable iff (!started) (!rst_n || !por_n) |-> !(mem_en || mem_we || mem_re);
  endproperty
  a_mem_quiet_in_reset: assert property (p_mem_quiet_in_reset)
    else tb_error("MBS-4: memory port active while the engine is in reset");

  property p_por_outputs;
    @(posedge clk_i) disable iff (!started) !por_n |-> !(quiesce_req || clamp || part_reset);
  endproperty
  a_por_outputs: assert property (p_por_outputs)
    else tb_error("PAR-9: partition sequencer outputs high in power-on reset");
endinterface

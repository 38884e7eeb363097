// =============================================================================
// tb_lhs_tap.sv
// Unit testbench for the TAP with the register file
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_tap;

  import lhs_pkg::*;

  // ===========================================================================
  // Constants from the specification
  // ===========================================================================

  localparam logic [31:0] IDCODE_VALUE   = 32'h14C4_8001;
  localparam logic [4:0]  IR_IDCODE      = 5'h01;
  localparam logic [4:0]  IR_REG_ACCESS  = 5'h08;
  localparam logic [4:0]  IR_SIB_SELECT  = 5'h09;
  localparam logic [4:0]  IR_BYPASS      = 5'h1F;
  localparam int          REG_DR_BITS    = 45;
  localparam int          ADDR_ID        = 'h000;
  localparam int          ADDR_VERSION   = 'h004;
  localparam int          ADDR_CTRL      = 'h008;
  localparam int          ADDR_IRQ_EN    = 'h014;
  localparam int          ADDR_CMD_PUSH  = 'h024;
  localparam int          ADDR_QUEUE     = 'h02C;
  localparam int          ADDR_UNMAPPED  = 'h134;
  localparam int          QUEUE_ENTRIES  = 16;
  localparam int          ADDR_CGROUP    = 'h100;
  localparam int          ADDR_RING_TAIL = 'h12C;
  localparam real         TCK_HALF       = 10.0;
  localparam real         CLK_HALF       = 1.667;
  localparam real         LOCK_DELAY     = 3 * 2 * CLK_HALF;

  // ===========================================================================
  // Clocks, resets and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic tck = 1'b0;
  logic trst_n;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;

  always #(CLK_HALF) clk = !clk;

  // Resets are asserted at time zero, ahead of the rising edge that a
  // simulator may give every clock at time zero
  initial begin
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end

  logic [APB_ADDR_W-1:0]                   paddr = '0;
  logic                                    psel = 1'b0;
  logic                                    penable = 1'b0;
  logic                                    pwrite = 1'b0;
  logic [31:0]                             pwdata = '0;
  logic                                    pready;
  logic [31:0]                             prdata;
  logic                                    pslverr;

  logic                                    tap_req;
  logic                                    tap_write;
  logic [APB_ADDR_W-1:0]                   tap_addr;
  logic [31:0]                             tap_wdata;
  logic [31:0]                             tap_rdata;
  logic                                    tap_err;
  logic                                    tap_done;
  logic                                    tap_lock;
  lhs_dbg_req_t [NUM_PART-1:0]             dbg_req;
  logic [NUM_PART-1:0]                     dbg_tdo;

  lhs_cfg_t                                cfg;
  lhs_tables_t                             tables;
  lhs_tables_t                             shadow;
  logic                                    commit_pending;
  logic [QUEUE_DEPTH-1:0]                  q_valid;
  lhs_cmd_t [QUEUE_DEPTH-1:0]              q_cmd;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older;
  logic [QUEUE_DEPTH-1:0]                  q_alloc;
  logic                                    sw_abort;
  logic [PART_W-1:0]                       sw_abort_part;
  logic                                    sw_release;
  logic [PART_W-1:0]                       sw_release_part;
  logic                                    irq;
  logic                                    fault;

  lhs_tap u_tap (
    .tck_i       (tck),
    .trst_ni     (trst_n),
    .tms_i       (tms),
    .tdi_i       (tdi),
    .tdo_o       (tdo),
    .tdo_en_o    (tdo_en),
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .tap_req_o   (tap_req),
    .tap_write_o (tap_write),
    .tap_addr_o  (tap_addr),
    .tap_wdata_o (tap_wdata),
    .tap_rdata_i (tap_rdata),
    .tap_err_i   (tap_err),
    .tap_done_i  (tap_done),
    .tap_lock_o  (tap_lock),
    .dbg_req_o   (dbg_req),
    .dbg_tdo_i   (dbg_tdo)
  );

  lhs_regs u_regs (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .paddr_i           (paddr),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .pprot_i           (3'd0),
    .pwdata_i          (pwdata),
    .pstrb_i           (pwrite ? 4'hF : 4'h0),
    .pready_o          (pready),
    .prdata_o          (prdata),
    .pslverr_o         (pslverr),
    .tap_req_i         (tap_req),
    .tap_write_i       (tap_write),
    .tap_addr_i        (tap_addr),
    .tap_wdata_i       (tap_wdata),
    .tap_rdata_o       (tap_rdata),
    .tap_err_o         (tap_err),
    .tap_done_o        (tap_done),
    .tap_lock_i        (tap_lock),
    .cfg_o             (cfg),
    .tables_o          (tables),
    .shadow_o          (shadow),
    .commit_pending_o  (commit_pending),
    .commit_apply_i    (1'b0),
    .q_valid_o         (q_valid),
    .q_cmd_o           (q_cmd),
    .q_older_o         (q_older),
    .q_alloc_o         (q_alloc),
    .q_remove_i        (1'b0),
    .q_remove_idx_i    ('0),
    .q_inflight_i      ('0),
    .sw_abort_o        (sw_abort),
    .sw_abort_part_o   (sw_abort_part),
    .sw_release_o      (sw_release),
    .sw_release_part_o (sw_release_part),
    .part_status_i     ('0),
    .pwr_status_i      ('0),
    .ring_head_i       (16'h0),
    .events_i          ('0),
    .unverified_i      ('0),
    .irq_o             (irq),
    .fault_o           (fault)
  );

  // ===========================================================================
  // Debug segments: segment p is 2 + p % 5 bits long
  // ===========================================================================

  localparam int SEG_MAX = 6;

  function automatic int seg_len(int p);
    return 2 + p % 5;
  endfunction

  function automatic logic [SEG_MAX-1:0] seg_capture(int p);
    return SEG_MAX'(p * 37 + 5);
  endfunction

  logic [NUM_PART-1:0][SEG_MAX-1:0] seg_shift_q;
  logic [NUM_PART-1:0][SEG_MAX-1:0] seg_update_q;

  for (genvar p = 0; p < NUM_PART; p++) begin : g_seg
    localparam int L = 2 + p % 5;
    always_ff @(posedge tck or negedge trst_n) begin
      if (!trst_n) begin
        seg_shift_q[p]  <= '0;
        seg_update_q[p] <= '0;
      end else begin
        if (dbg_req[p].capture) seg_shift_q[p] <= seg_capture(p) & SEG_MAX'((1 << L) - 1);
        if (dbg_req[p].shift) begin
          seg_shift_q[p] <= SEG_MAX'({dbg_req[p].tdi, seg_shift_q[p][L-1:1]});
        end
        if (dbg_req[p].update) seg_update_q[p] <= seg_shift_q[p];
      end
    end
    assign dbg_tdo[p] = seg_shift_q[p][0];
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors = 0;
  int checks = 0;

  task automatic fail(string msg);
    errors++;
    $error("ERROR %s (time %0t)", msg, $time);
  endtask

  task automatic expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, expected %h", what, got, want));
  endtask

  // TDO must only change on a falling edge of TCK
  always @(tdo) begin
    if (trst_n && tck !== 1'b0 && $time > 0) fail("TDO changed while TCK high");
  end

  // ===========================================================================
  // TAP driver
  // ===========================================================================

  // Instruction as the driver tasks leave it, and the time it took effect.
  // During a TMS reset the change is left open until the reset is done.
  logic [4:0] ir_current = IR_IDCODE;
  real        ir_changed = 0.0;
  bit         ir_settling = 0;

  task automatic tck_cycle(input logic tms_v, input logic tdi_v, output logic tdo_v);
    tms = tms_v;
    tdi = tdi_v;
    #(TCK_HALF);
    tdo_v = tdo;
    tck = 1'b1;
    #(TCK_HALF);
    tck = 1'b0;
  endtask

  task automatic tck_idle(int n);
    logic unused;
    repeat (n) tck_cycle(1'b0, 1'b0, unused);
  endtask

  task automatic tms_reset();
    logic unused;
    ir_settling = 1;
    repeat (5) tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    ir_current  = IR_IDCODE;
    ir_changed  = $realtime;
    ir_settling = 0;
  endtask

  // TRST pulse from Run-Test/Idle, back to Run-Test/Idle. TCK keeps running
  // while TRST is low so that the reset spans a clock edge. Under Verilator a
  // reset between two edges trips the lhs_sync check that looks back one edge.
  task automatic trst_pulse();
    logic unused;
    trst_n     = 1'b0;
    ir_current = IR_IDCODE;
    ir_changed = $realtime;
    tck_idle(2);
    trst_n = 1'b1;
    tck_cycle(1'b0, 1'b0, unused);
  endtask

  // From Run-Test/Idle to Run-Test/Idle
  task automatic shift_ir(input logic [4:0] value, output logic [4:0] captured);
    logic unused;
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    for (int i = 0; i < 5; i++) begin
      tck_cycle(i == 4, value[i], captured[i]);
    end
    tck_cycle(1'b1, 1'b0, unused);

    // Update-IR to Run-Test/Idle, the edge at which the instruction changes
    tms = 1'b0;
    tdi = 1'b0;
    #(TCK_HALF);
    tck        = 1'b1;
    ir_current = value;
    ir_changed = $realtime;
    #(TCK_HALF);
    tck = 1'b0;
  endtask

  task automatic set_ir(logic [4:0] value);
    logic [4:0] captured;
    shift_ir(value, captured);
    expect_eq("Capture-IR value", 64'(captured), 64'h1);
  endtask

  task automatic shift_dr(input int n, input logic [127:0] din, output logic [127:0] dout,
                          input bit stop_in_update = 0);
    logic unused;
    dout = '0;
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    for (int i = 0; i < n; i++) begin
      tck_cycle(i == n - 1, din[i], dout[i]);
    end
    tck_cycle(1'b1, 1'b0, unused);
    if (!stop_in_update) tck_cycle(1'b0, 1'b0, unused);
  endtask

  function automatic logic [127:0] reg_dr(bit write, int addr, logic [31:0] data);
    return 128'({write, 12'(addr), data});
  endfunction

  task automatic reg_write(int addr, logic [31:0] data);
    logic [127:0] dout;
    shift_dr(REG_DR_BITS, reg_dr(1, addr, data), dout);
    tck_idle(8);
  endtask

  task automatic reg_read(int addr, output logic [31:0] data);
    logic [127:0] dout;
    shift_dr(REG_DR_BITS, reg_dr(0, addr, 0), dout);
    tck_idle(8);
    shift_dr(REG_DR_BITS, reg_dr(0, addr, 0), dout);
    tck_idle(8);
    expect_eq("REG_ACCESS valid", 64'(dout[32]), 64'h1);
    expect_eq("REG_ACCESS busy", 64'(dout[33]), 64'h0);
    expect_eq("REG_ACCESS error", 64'(dout[34]), 64'h0);
    data = dout[31:0];
  endtask

  // One access, then a scan that captures its result with the flags
  task automatic reg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] data, output logic error);
    logic [127:0] dout;
    shift_dr(REG_DR_BITS, reg_dr(write, addr, wdata), dout);
    tck_idle(8);
    shift_dr(REG_DR_BITS, reg_dr(0, ADDR_ID, 0), dout);
    tck_idle(8);
    expect_eq($sformatf("valid after access to %03h", addr), 64'(dout[32]), 64'h1);
    expect_eq($sformatf("busy after access to %03h", addr), 64'(dout[33]), 64'h0);
    expect_eq("captured bits 44:35", 64'(dout[44:35]), 64'h0);
    data  = dout[31:0];
    error = dout[34];
  endtask

  // ===========================================================================
  // APB driver
  // ===========================================================================

  logic [31:0] last_rdata;
  logic        last_err;

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    last_rdata = prdata;
    last_err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_idcode();
    logic [127:0] dout;
    shift_dr(32, '0, dout);
    expect_eq("IDCODE after TRST", 64'(dout[31:0]), 64'(IDCODE_VALUE));
    set_ir(IR_BYPASS);
    tms_reset();
    shift_dr(32, 128'hFFFF_FFFF, dout);
    expect_eq("IDCODE after TMS reset", 64'(dout[31:0]), 64'(IDCODE_VALUE));
    shift_dr(64, {64'h0, 32'h0, 32'h1234_5678}, dout);
    expect_eq("IDCODE shift-through", 64'(dout[63:0]), {32'h1234_5678, IDCODE_VALUE});
  endtask

  // Instruction and data scans that stop in Pause-IR and Pause-DR halfway
  task automatic test_pause();
    logic         unused;
    logic [4:0]   ir_out;
    logic [31:0]  dr_out;
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    for (int i = 0; i < 5; i++) begin
      tck_cycle(i == 1 || i == 4, IR_IDCODE[i], ir_out[i]);
      if (i == 1) begin
        tck_cycle(1'b0, 1'b0, unused);
        tck_cycle(1'b0, 1'b0, unused);
        tck_cycle(1'b1, 1'b0, unused);
        tck_cycle(1'b0, 1'b0, unused);
      end
    end
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    expect_eq("Capture-IR value through Pause-IR", 64'(ir_out), 64'h1);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    for (int i = 0; i < 32; i++) begin
      tck_cycle(i == 15 || i == 31, 1'b0, dr_out[i]);
      if (i == 15) begin
        tck_cycle(1'b0, 1'b0, unused);
        tck_cycle(1'b1, 1'b0, unused);
        tck_cycle(1'b0, 1'b0, unused);
      end
    end
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    expect_eq("IDCODE through Pause-DR", 64'(dr_out), 64'(IDCODE_VALUE));
  endtask

  task automatic test_bypass();
    logic [127:0] din;
    logic [127:0] dout;
    logic [4:0]   codes [3] = '{IR_BYPASS, 5'h05, 5'h00};
    foreach (codes[k]) begin
      set_ir(codes[k]);
      din = {$urandom(), $urandom()};
      shift_dr(64, din, dout);
      expect_eq($sformatf("BYPASS with IR %02h", codes[k]), dout[63:0], {din[62:0], 1'b0});
    end
  endtask

  task automatic test_reg_access();
    logic [31:0] d;
    set_ir(IR_REG_ACCESS);
    reg_read(ADDR_ID, d);
    expect_eq("TAP read of ID", 64'(d), 64'h4C48_5342);
    for (int i = 0; i < 10; i++) begin
      logic [31:0] v = $urandom();
      int a = (i % 2 == 0) ? ADDR_CGROUP + 4 * (i % 8) : ADDR_RING_TAIL;
      reg_write(a, v);
      reg_read(a, d);
      expect_eq("TAP write then read", 64'(d), 64'(a == ADDR_RING_TAIL ? {16'h0, v[15:0]} : {8'h0, v[23:0]}));
    end
    reg_write(ADDR_IRQ_EN, 32'h5A);

    // Lock: APB is refused while REG_ACCESS is the instruction
    apb(0, ADDR_IRQ_EN, 0);
    expect_eq("APB under lock PSLVERR", 64'(last_err), 64'h1);
    apb(1, ADDR_IRQ_EN, 32'hFF);
    expect_eq("APB write under lock PSLVERR", 64'(last_err), 64'h1);
    set_ir(IR_IDCODE);
    #(20);
    apb(0, ADDR_IRQ_EN, 0);
    expect_eq("APB after unlock PSLVERR", 64'(last_err), 64'h0);
    expect_eq("TAP write seen over APB", 64'(last_rdata), 64'h5A);
    apb(1, ADDR_CTRL, 32'h1);
    set_ir(IR_REG_ACCESS);
    reg_read(ADDR_CTRL, d);
    expect_eq("APB write seen over TAP", 64'(d), 64'h1);
    set_ir(IR_BYPASS);
  endtask

  // Accesses that APB would refuse set ERROR with VALID, and the next access
  // clears it when it starts
  task automatic test_error();
    logic [127:0] dout;
    logic [31:0]  d;
    logic         e;
    logic [31:0]  queued;
    set_ir(IR_REG_ACCESS);

    reg_access(0, ADDR_ID, 0, d, e);
    expect_eq("read of ID error", 64'(e), 64'h0);
    expect_eq("read of ID data", 64'(d), 64'h4C48_5342);

    reg_access(1, ADDR_VERSION, 32'hFFFF_FFFF, d, e);
    expect_eq("write to RO error", 64'(e), 64'h1);
    expect_eq("write to RO data", 64'(d), 64'h0);
    reg_read(ADDR_VERSION, d);
    expect_eq("RO register unchanged", 64'(d), 64'h0001_0002);

    reg_access(0, ADDR_UNMAPPED, 0, d, e);
    expect_eq("read outside the map error", 64'(e), 64'h1);
    expect_eq("read outside the map data", 64'(d), 64'h0);
    reg_access(1, ADDR_UNMAPPED, 32'h1234_5678, d, e);
    expect_eq("write outside the map error", 64'(e), 64'h1);

    // The next access clears ERROR when it starts: a scan right after the
    // start sees it busy or done, never with ERROR
    shift_dr(REG_DR_BITS, reg_dr(1, ADDR_CGROUP, 32'h0000_0077), dout);
    shift_dr(REG_DR_BITS, reg_dr(0, ADDR_ID, 0), dout);
    expect_eq("error cleared at start", 64'(dout[34]), 64'h0);
    checks++;
    if (dout[32] === dout[33]) fail("access neither busy nor valid right after its start");
    tck_idle(8);
    shift_dr(REG_DR_BITS, reg_dr(0, ADDR_ID, 0), dout);
    tck_idle(8);
    expect_eq("good write error", 64'(dout[34]), 64'h0);
    expect_eq("good write valid", 64'(dout[32]), 64'h1);

    // Push refusals: bad partition, bad divider, then a full queue
    reg_access(1, ADDR_CMD_PUSH, 32'h0010_0018, d, e);
    expect_eq("push with PART 24 error", 64'(e), 64'h1);
    reg_access(1, ADDR_CMD_PUSH, 32'h0003_0001, d, e);
    expect_eq("push with DIV 3 error", 64'(e), 64'h1);
    for (int i = 0; i < QUEUE_ENTRIES; i++) begin
      reg_access(1, ADDR_CMD_PUSH, 32'h0010_0000 | 32'(i), d, e);
      expect_eq($sformatf("push %0d error", i), 64'(e), 64'h0);
    end
    reg_read(ADDR_QUEUE, queued);
    expect_eq("queue full", 64'(queued[8]), 64'h1);
    reg_access(1, ADDR_CMD_PUSH, 32'h0010_0005, d, e);
    expect_eq("push to a full queue error", 64'(e), 64'h1);
    reg_read(ADDR_QUEUE, d);
    expect_eq("refused push has no effect", 64'(d), 64'(queued));

    // The lock holds APB off but never the TAP itself
    reg_access(1, ADDR_IRQ_EN, 32'h0000_0003, d, e);
    expect_eq("write under own lock error", 64'(e), 64'h0);
    apb(0, ADDR_IRQ_EN, 0);
    expect_eq("APB under lock PSLVERR", 64'(last_err), 64'h1);
    reg_read(ADDR_IRQ_EN, d);
    expect_eq("write under own lock took effect", 64'(d), 64'h3);

    // A TAP reset clears ERROR with VALID
    reg_access(1, ADDR_ID, 0, d, e);
    expect_eq("error before TAP reset", 64'(e), 64'h1);
    tms_reset();
    set_ir(IR_REG_ACCESS);
    shift_dr(REG_DR_BITS, '0, dout);
    expect_eq("valid after TAP reset", 64'(dout[32]), 64'h0);
    expect_eq("error after TAP reset", 64'(dout[34]), 64'h0);
    tck_idle(8);
    set_ir(IR_IDCODE);
  endtask

  task automatic test_tap_reset();
    logic [127:0] dout;
    logic [31:0]  d;
    logic [31:0]  apb_value;
    // The reset falls between 0 and 20 ns after the rising edge that leaves
    // Update-DR and starts the access
    for (int k = 0; k < 21; k++) begin
      logic [31:0] v = 32'($urandom()) & 32'h00FF_FFFF;
      set_ir(IR_REG_ACCESS);
      shift_dr(REG_DR_BITS, reg_dr(1, ADDR_CGROUP, v), dout, 1);
      tms = 1'b0;
      #(TCK_HALF);
      tck = 1'b1;
      fork
        begin
          #(TCK_HALF);
          tck = 1'b0;
        end
        begin
          #(k * 1.0);
          trst_n = 1'b0;
        end
      join
      tck_idle(2);
      trst_n = 1'b1;
      tck_idle(1);
      apb(0, ADDR_CGROUP, 0);
      expect_eq("APB after TAP reset PSLVERR", 64'(last_err), 64'h0);
      apb_value = last_rdata;
      checks++;
      if (k >= 12 && apb_value !== v) fail("access in flight did not complete centrally");
      set_ir(IR_REG_ACCESS);
      shift_dr(REG_DR_BITS, '0, dout);
      expect_eq("no result after TAP reset", 64'(dout[32]), 64'h0);
      tck_idle(8);
      reg_read(ADDR_CGROUP, d);
      expect_eq("first access after TAP reset", 64'(d), 64'(apb_value));
      set_ir(IR_IDCODE);
    end

    // Test-Logic-Reset through TMS right after an access starts: the result
    // is discarded. A central reset holds the access until the TAP has left
    // Test-Logic-Reset, so the result arrives in Run-Test/Idle.
    set_ir(IR_REG_ACCESS);
    reg_read(ADDR_ID, d);
    @(negedge clk);
    rst_n = 1'b0;
    shift_dr(REG_DR_BITS, reg_dr(0, ADDR_ID, 0), dout, 1);
    tms_reset();
    tck_idle(2);
    rst_n = 1'b1;
    tck_idle(12);
    set_ir(IR_REG_ACCESS);
    shift_dr(REG_DR_BITS, '0, dout);
    expect_eq("result discarded after TMS reset", 64'(dout[32]), 64'h0);
    expect_eq("busy after TMS reset", 64'(dout[33]), 64'h0);
    tck_idle(8);
    reg_read(ADDR_ID, d);
    expect_eq("access after TMS reset", 64'(d), 64'h4C48_5342);
    set_ir(IR_IDCODE);

    // TMS reset while REG_ACCESS is selected releases the lock
    set_ir(IR_REG_ACCESS);
    #(20);
    apb(0, ADDR_ID, 0);
    expect_eq("locked before TMS reset", 64'(last_err), 64'h1);
    tms_reset();
    #(20);
    apb(0, ADDR_ID, 0);
    expect_eq("unlocked after TMS reset", 64'(last_err), 64'h0);
  endtask

  task automatic test_central_reset();
    logic [127:0] dout;
    logic [31:0]  d;
    int           kept = 0;
    set_ir(IR_REG_ACCESS);
    shift_dr(REG_DR_BITS, reg_dr(1, ADDR_RING_TAIL, 32'h1234), dout);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    tck_idle(10);
    shift_dr(REG_DR_BITS, '0, dout);
    expect_eq("access across central reset valid", 64'(dout[32]), 64'h1);
    expect_eq("access across central reset busy", 64'(dout[33]), 64'h0);
    reg_read(ADDR_RING_TAIL, d);
    checks++;
    if (d !== 32'h1234 && d !== 32'h0) fail("RING_TAIL after central reset");

    // The central reset falls at every point of an access, from its start to
    // well after its result has returned. A write to RING_TAIL shows whether
    // it executed after the reset, and a write to ID must return ERROR.
    for (int k = 0; k < 48; k++) begin
      logic [31:0] v;
      bit          refused;
      v       = 32'h100 + 32'(k);
      refused = (k % 3 == 2);
      shift_dr(REG_DR_BITS, reg_dr(1, refused ? ADDR_ID : ADDR_RING_TAIL, v), dout, 1);
      fork
        tck_idle(16);
        begin
          #(TCK_HALF + 1.667 * k);
          rst_n = 1'b0;
          #(5.0 + 0.37 * (k % 9));
          rst_n = 1'b1;
        end
      join
      shift_dr(REG_DR_BITS, reg_dr(0, ADDR_ID, 0), dout);
      expect_eq($sformatf("central reset at %0d: valid", k), 64'(dout[32]), 64'h1);
      expect_eq($sformatf("central reset at %0d: busy", k), 64'(dout[33]), 64'h0);
      expect_eq($sformatf("central reset at %0d: error", k), 64'(dout[34]), 64'(refused));
      tck_idle(8);
      reg_read(ADDR_RING_TAIL, d);
      checks++;
      if (!refused && d === v) begin
        kept++;
      end else if (d !== 32'h0) begin
        fail($sformatf("central reset at %0d: RING_TAIL %h", k, d));
      end
    end
    $display("accesses kept across a central reset: %0d", kept);
    checks++;
    if (kept == 0) fail("no access was executed after a central reset");
    set_ir(IR_IDCODE);
  endtask

  // The registers must see the lock from three central cycles after an
  // instruction change on, exactly while REG_ACCESS is current
  bit lock_checked = 0;
  int lock_samples[2] = '{0, 0};

  always @(posedge clk) begin
    if (lock_checked && !ir_settling && ($realtime - ir_changed) > LOCK_DELAY) begin
      lock_samples[tap_lock === 1'b1]++;
      if (tap_lock !== (ir_current == IR_REG_ACCESS)) begin
        fail($sformatf("lock %b with instruction %02h since %0.3f ns", tap_lock, ir_current,
                       ir_changed));
      end
    end
  end

  localparam int LOCK_TMS_RESET = 32;
  localparam int LOCK_TRST = 33;

  // Instruction changes into and out of REG_ACCESS, among them pairs of codes
  // that straddle it (0x09 to 0x00, 0x18 to IDCODE at a TAP reset). Each is
  // followed by an APB write and read of CGROUP[0], then a data scan, which
  // under REG_ACCESS writes CGROUP[1].
  task automatic test_lock();
    int           steps [$];
    logic [31:0]  cgroup;
    logic [31:0]  v;
    logic [127:0] dout;
    bit           locked;

    steps = '{IR_REG_ACCESS, IR_SIB_SELECT, 'h00, IR_REG_ACCESS, 'h18, LOCK_TMS_RESET,
              IR_REG_ACCESS, LOCK_TRST, 'h18, IR_REG_ACCESS, 'h0A, IR_REG_ACCESS, 'h0C,
              IR_REG_ACCESS, IR_BYPASS, IR_SIB_SELECT, LOCK_TMS_RESET, 'h18, LOCK_TRST,
              IR_IDCODE, IR_REG_ACCESS, IR_SIB_SELECT, IR_REG_ACCESS, 'h00};
    repeat (40) begin
      int pick = $urandom_range(0, 19);
      if (pick < 8) begin
        steps.push_back(IR_REG_ACCESS);
      end else if (pick < 10) begin
        steps.push_back(LOCK_TMS_RESET);
      end else if (pick < 11) begin
        steps.push_back(LOCK_TRST);
      end else begin
        steps.push_back($urandom_range(0, 31));
      end
    end

    cgroup = 32'h0012_3456;
    apb(1, ADDR_CGROUP, cgroup);
    expect_eq("CGROUP[0] write before the lock", 64'(last_err), 64'h0);
    lock_checked = 1;

    foreach (steps[k]) begin
      if (steps[k] == LOCK_TMS_RESET) begin
        tms_reset();
      end else if (steps[k] == LOCK_TRST) begin
        trst_pulse();
      end else begin
        set_ir(5'(steps[k]));
      end

      locked = ir_current == IR_REG_ACCESS;
      v      = 32'($urandom()) & 32'h00FF_FFFF;
      apb(1, ADDR_CGROUP, v);
      expect_eq($sformatf("step %0d, IR %02h: APB write PSLVERR", k, ir_current),
                64'(last_err), 64'(locked));
      if (!locked) cgroup = v;
      apb(0, ADDR_CGROUP, 0);
      expect_eq($sformatf("step %0d, IR %02h: APB read PSLVERR", k, ir_current),
                64'(last_err), 64'(locked));
      if (!locked) begin
        expect_eq($sformatf("step %0d: CGROUP[0] over APB", k), 64'(last_rdata), 64'(cgroup));
      end

      shift_dr(locked ? REG_DR_BITS : 8, reg_dr(1, ADDR_CGROUP + 4, v), dout);
      tck_idle(8);
    end

    lock_checked = 0;
    $display("lock samples: %0d free, %0d locked", lock_samples[0], lock_samples[1]);
    checks++;
    if (lock_samples[0] < 100 || lock_samples[1] < 100) fail("too few lock samples");
    set_ir(IR_IDCODE);
  endtask

  task automatic test_sib();
    logic [127:0] dout;
    logic [127:0] din;
    bit           open [NUM_PART];
    int           len;
    set_ir(IR_SIB_SELECT);
    shift_dr(NUM_PART, '0, dout);
    expect_eq("closed SIB chain", 64'(dout[NUM_PART-1:0]), 64'h0);

    // Open SIBs 3 and 10
    din = '0;
    din[3]  = 1'b1;
    din[10] = 1'b1;
    shift_dr(NUM_PART, din, dout);
    foreach (open[p]) open[p] = (p == 3 || p == 10);

    // Chain order from TDO: segment p (if open) then SIB p, for p = 0 .. 23
    len = NUM_PART + seg_len(3) + seg_len(10);
    din = {$urandom(), $urandom(), $urandom(), $urandom()};
    begin
      logic [127:0] expect_out;
      int           pos;
      int           seg_in_pos [NUM_PART];
      pos = 0;
      expect_out = '0;
      for (int p = 0; p < NUM_PART; p++) begin
        if (open[p]) begin
          for (int b = 0; b < seg_len(p); b++) expect_out[pos + b] = seg_capture(p)[b];
          seg_in_pos[p] = pos;
          pos += seg_len(p);
        end
        expect_out[pos] = open[p];
        pos++;
      end
      shift_dr(len, din, dout);
      checks++;
      if (dout[63:0] !== expect_out[63:0]) begin
        fail($sformatf("SIB chain out %h, expected %h", dout[63:0], expect_out[63:0]));
      end
      // Each segment's update register holds the bits that ended in it
      for (int p = 0; p < NUM_PART; p++) begin
        if (open[p]) begin
          logic [SEG_MAX-1:0] want = '0;
          for (int b = 0; b < seg_len(p); b++) want[b] = din[seg_in_pos[p] + b];
          expect_eq($sformatf("segment %0d update", p), 64'(seg_update_q[p]), 64'(want));
        end
      end
    end
    set_ir(IR_IDCODE);
    tms_reset();
    set_ir(IR_SIB_SELECT);
    shift_dr(NUM_PART, '0, dout);
    expect_eq("SIBs closed after reset", 64'(dout[NUM_PART-1:0]), 64'h0);
    set_ir(IR_IDCODE);
  endtask

  // ===========================================================================
  // OpenOCD over remote bitbang
  // ===========================================================================

  import "DPI-C" function int rbb_open();
  import "DPI-C" function int rbb_accept(int timeout_ms);
  import "DPI-C" function int rbb_next(int timeout_ms);
  import "DPI-C" function void rbb_send(int value);
  import "DPI-C" function void rbb_close();

  localparam logic [31:0] OCD_CGROUP0 = 32'h00A5_5A3C;

  // The debugger checks the IDCODE at init, writes CGROUP[0], reads ID and
  // writes the value it read into CGROUP[1]. It then writes ID, which is
  // refused, and writes the captured flags (bits 34:32) into CGROUP[2]. The registers are checked over APB
  // afterwards, so each step must have worked through the TAP.
  task automatic write_openocd_script(int port);
    int fd;
    fd = $fopen("openocd_rbb.cfg", "w");
    $fdisplay(fd, "adapter driver remote_bitbang");
    $fdisplay(fd, "remote_bitbang host 127.0.0.1");
    $fdisplay(fd, "remote_bitbang port %0d", port);
    $fdisplay(fd, "transport select jtag");
    $fdisplay(fd, "adapter speed 1000");
    $fdisplay(fd, "jtag newtap lhs tap -irlen 5 -ircapture 0x01 -irmask 0x03 -expected-id 0x%08h", IDCODE_VALUE);
    $fdisplay(fd, "init");
    $fdisplay(fd, "irscan lhs.tap 0x%02h", IR_REG_ACCESS);
    $fdisplay(fd, "drscan lhs.tap 45 0x%012h", reg_dr(1, ADDR_CGROUP, OCD_CGROUP0)[44:0]);
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "drscan lhs.tap 45 0x%012h", reg_dr(0, ADDR_ID, 0)[44:0]);
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "set captured [drscan lhs.tap 45 0x%012h]", reg_dr(0, ADDR_ID, 0)[44:0]);
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "echo \"captured $captured\"");
    $fdisplay(fd, "set data [expr \"0x$captured & 0xFFFFFFFF\"]");
    $fdisplay(fd, "set word [format %%012x [expr {(1 << 44) | (0x%03h << 32) | $data}]]", ADDR_CGROUP + 4);
    $fdisplay(fd, "drscan lhs.tap 45 0x$word");
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "drscan lhs.tap 45 0x%012h", reg_dr(1, ADDR_ID, 0)[44:0]);
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "set captured [drscan lhs.tap 45 0x%012h]", reg_dr(0, ADDR_ID, 0)[44:0]);
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "set flags [expr \"(0x$captured >> 32) & 0x7\"]");
    $fdisplay(fd, "set word [format %%012x [expr {(1 << 44) | (0x%03h << 32) | $flags}]]", ADDR_CGROUP + 8);
    $fdisplay(fd, "drscan lhs.tap 45 0x$word");
    $fdisplay(fd, "runtest 16");
    $fdisplay(fd, "irscan lhs.tap 0x%02h", IR_IDCODE);
    $fdisplay(fd, "shutdown");
    $fclose(fd);
  endtask

  task automatic test_openocd();
    int          port;
    int          cmd;
    int          commands;
    logic [31:0] d;
    port = rbb_open();
    if (port < 0) begin
      fail("cannot open a loopback port for the remote bitbang server");
      return;
    end
    write_openocd_script(port);
    void'($system("openocd -f openocd_rbb.cfg > openocd_rbb.log 2>&1 &"));
    if (rbb_accept(20000) != 0) begin
      fail("OpenOCD did not connect");
      rbb_close();
      return;
    end
    commands = 0;
    forever begin
      cmd = rbb_next(20000);
      if (cmd < 0 || cmd == "Q") break;
      commands++;
      if (cmd >= "0" && cmd <= "7") begin
        tms = cmd[1];
        tdi = cmd[0];
        tck = cmd[2];
        #(TCK_HALF);
      end else if (cmd == "R") begin
        rbb_send(int'(tdo));
      end else if (cmd >= "r" && cmd <= "u") begin
        trst_n = !(cmd == "t" || cmd == "u");
        #(TCK_HALF);
      end
    end
    rbb_close();
    tck = 1'b0;
    trst_n = 1'b1;
    checks++;
    if (commands < 100) fail($sformatf("OpenOCD sent only %0d commands", commands));
    #(100);
    apb(0, ADDR_CGROUP, 0);
    expect_eq("CGROUP[0] written by OpenOCD", 64'(last_rdata), 64'(OCD_CGROUP0 & 32'h00FF_FFFF));
    apb(0, ADDR_CGROUP + 4, 0);
    expect_eq("ID read by OpenOCD, written to CGROUP[1]", 64'(last_rdata), 64'h0048_5342);
    apb(0, ADDR_CGROUP + 8, 0);
    expect_eq("ERROR, BUSY and VALID of a write to ID, seen by OpenOCD", 64'(last_rdata), 64'h5);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "all";
    $display("tb_lhs_tap: test %s", name);
    tck_idle(2);
    rst_n  = 1'b1;
    trst_n = 1'b1;
    tms_reset();
    if (name == "idcode" || name == "all") test_idcode();
    if (name == "bypass" || name == "all") test_bypass();
    if (name == "pause" || name == "all") test_pause();
    if (name == "reg_access" || name == "all") test_reg_access();
    if (name == "error" || name == "all") test_error();
    if (name == "tap_reset" || name == "all") test_tap_reset();
    if (name == "central_reset" || name == "all") test_central_reset();
    if (name == "sib" || name == "all") test_sib();
    if (name == "lock" || name == "all") test_lock();
    if (name == "openocd") test_openocd();
    tck_idle(4);
    if (checks < 2) fail($sformatf("only %0d checks ran", checks));
    if (errors == 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "FATAL timeout");
  end

endmodule

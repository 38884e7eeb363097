// =============================================================================
// tb_lhs_regs.sv
// Unit testbench for the register file and command queue
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_regs;

  import lhs_pkg::*;
  import regs_model_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1.667 clk = !clk;

  logic [APB_ADDR_W-1:0]                   paddr = '0;
  logic                                    psel = 1'b0;
  logic                                    penable = 1'b0;
  logic                                    pwrite = 1'b0;
  logic [2:0]                              pprot = '0;
  logic [31:0]                             pwdata = '0;
  logic [3:0]                              pstrb = '0;
  logic                                    pready;
  logic [31:0]                             prdata;
  logic                                    pslverr;
  logic                                    tap_req = 1'b0;
  logic                                    tap_write = 1'b0;
  logic [APB_ADDR_W-1:0]                   tap_addr = '0;
  logic [31:0]                             tap_wdata = '0;
  logic [31:0]                             tap_rdata;
  logic                                    tap_done;
  logic                                    tap_lock = 1'b0;
  lhs_cfg_t                                cfg;
  lhs_tables_t                             tables;
  lhs_tables_t                             shadow;
  logic                                    commit_pending;
  logic                                    commit_apply = 1'b0;
  logic [QUEUE_DEPTH-1:0]                  q_valid;
  lhs_cmd_t [QUEUE_DEPTH-1:0]              q_cmd;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older;
  logic [QUEUE_DEPTH-1:0]                  q_alloc;
  logic                                    q_remove = 1'b0;
  logic [QUEUE_IDX_W-1:0]                  q_remove_idx = '0;
  logic [QUEUE_DEPTH-1:0]                  inflight_tb = '0;
  logic [QUEUE_DEPTH-1:0]                  q_inflight;
  logic                                    sw_abort;
  logic [PART_W-1:0]                       sw_abort_part;
  logic                                    sw_release;
  logic [PART_W-1:0]                       sw_release_part;
  lhs_part_status_t [NUM_PART-1:0]         part_status = '0;
  lhs_pwr_status_t                         pwr_status = '0;
  logic [NUM_PART-1:0][COST_W-1:0]         part_tokens = '0;
  logic [15:0]                             ring_head = '0;
  lhs_events_t                             events = '0;
  logic [NUM_PART-1:0]                     unverified = '0;
  logic                                    irq;
  logic                                    fault;

  // The scheduler never keeps an entry in flight once it has left the queue
  assign q_inflight = inflight_tb & q_valid;

  lhs_regs u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .paddr_i           (paddr),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .pprot_i           (pprot),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pready_o          (pready),
    .prdata_o          (prdata),
    .pslverr_o         (pslverr),
    .tap_req_i         (tap_req),
    .tap_write_i       (tap_write),
    .tap_addr_i        (tap_addr),
    .tap_wdata_i       (tap_wdata),
    .tap_rdata_o       (tap_rdata),
    .tap_done_o        (tap_done),
    .tap_lock_i        (tap_lock),
    .cfg_o             (cfg),
    .tables_o          (tables),
    .shadow_o          (shadow),
    .commit_pending_o  (commit_pending),
    .commit_apply_i    (commit_apply),
    .q_valid_o         (q_valid),
    .q_cmd_o           (q_cmd),
    .q_older_o         (q_older),
    .q_alloc_o         (q_alloc),
    .q_remove_i        (q_remove),
    .q_remove_idx_i    (q_remove_idx),
    .q_inflight_i      (q_inflight),
    .sw_abort_o        (sw_abort),
    .sw_abort_part_o   (sw_abort_part),
    .sw_release_o      (sw_release),
    .sw_release_part_o (sw_release_part),
    .part_status_i     (part_status),
    .unverified_i      (unverified),
    .pwr_status_i      (pwr_status),
    .part_tokens_i     (part_tokens),
    .ring_head_i       (ring_head),
    .events_i          (events),
    .irq_o             (irq),
    .fault_o           (fault)
  );

  // ===========================================================================
  // Model and checker
  // ===========================================================================

  regs_inputs inputs = new();
  regs_model  model = new(inputs);

  int          errors = 0;
  int          checks = 0;
  bit          tap_pend = 0;
  bit          tap_wr_q = 0;
  int          tap_addr_q = 0;
  bit [31:0]   tap_wdata_q = '0;
  bit          exp_ready = 0;
  bit [31:0]   exp_rdata = '0;
  bit          exp_err = 0;
  bit          exp_tap_done = 0;
  bit [31:0]   exp_tap_rdata = '0;
  bit          exp_abort = 0;
  bit          exp_release = 0;
  int          exp_part = 0;
  bit          exp_irq = 0;
  bit          exp_fault = 0;
  bit [QUEUE_DEPTH-1:0] exp_alloc = '0;
  bit          triggers_on = 0;
  int          trigger_inserts [NUM_PART];

  // Last completed APB transfer, for directed checks
  bit [31:0]   last_rdata;
  bit          last_err;
  longint      last_exec_cycle;

  task automatic fail(string msg);
    errors++;
    $error("ERROR %s (cycle %0d)", msg, cycle);
  endtask

  function automatic bit older_expected(int i, int j);
    return model.q_stamp[i] < model.q_stamp[j];
  endfunction

  // Compare outputs that reflect the state before this edge
  task automatic compare_outputs();
    lhs_tables_t t_force;
    lhs_tables_t t_shadow;
    checks++;
    if (pready !== exp_ready) fail($sformatf("pready %0b, expected %0b", pready, exp_ready));
    if (pready && (prdata !== exp_rdata || pslverr !== exp_err)) begin
      fail($sformatf("APB response %08h/%0b, expected %08h/%0b", prdata, pslverr, exp_rdata, exp_err));
    end
    if (tap_done !== exp_tap_done) fail("tap_done");
    if (tap_done && tap_rdata !== exp_tap_rdata) begin
      fail($sformatf("tap_rdata %08h, expected %08h", tap_rdata, exp_tap_rdata));
    end
    if (sw_abort !== exp_abort || (sw_abort && sw_abort_part !== PART_W'(exp_part))) fail("sw_abort");
    if (sw_release !== exp_release || (sw_release && sw_release_part !== PART_W'(exp_part))) begin
      fail("sw_release");
    end
    if (!triggers_on && irq !== exp_irq) fail("irq_o");
    if (fault !== exp_fault) fail("fault_o");
    if (commit_pending !== model.commit_pending) fail("commit_pending_o");
    t_force  = model.tables(0);
    t_shadow = model.tables(1);
    if (tables !== t_force) fail("tables_o");
    if (shadow !== t_shadow) fail("shadow_o");
    if (cfg !== model.cfg()) fail("cfg_o");

    // Trigger insertions are adopted from the DUT, younger than all others
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (triggers_on && q_alloc[i] && !exp_alloc[i] && !model.q_valid[i] && q_valid[i]) begin
        model.q_valid[i] = 1;
        model.q_cmd[i]   = q_cmd[i];
        model.q_stamp[i] = ++model.stamp;
        exp_alloc[i]     = 1;
        trigger_inserts[q_cmd[i].part]++;
        if (q_cmd[i].target_div !== DIV_W'(model.value[TEMPLATE_CMD + 4 * q_cmd[i].part][20:16])
            || q_cmd[i].mode !== toggle_mode_e'(model.value[TEMPLATE_CMD + 4 * q_cmd[i].part][9:8])
            || q_cmd[i].kind !== sess_kind_e'(model.value[TEMPLATE_CMD + 4 * q_cmd[i].part][12])
            || q_cmd[i].launch !== launch_e'(model.value[TEMPLATE_CMD + 4 * q_cmd[i].part][13])
            || q_cmd[i].desc_addr !== model.value[TEMPLATE_ADR + 4 * q_cmd[i].part]) begin
          fail($sformatf("trigger entry %0d does not hold the template", i));
        end
        if (model.trigger_merges(int'(q_cmd[i].part), q_cmd[i].kind, q_cmd[i].launch, i)) begin
          fail($sformatf("trigger entry %0d inserted beside a queued command of its kind and launch",
                         i));
        end
      end
    end
    if (q_alloc !== exp_alloc) fail($sformatf("q_alloc %04h, expected %04h", q_alloc, exp_alloc));
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (q_valid[i] !== model.q_valid[i]) fail($sformatf("q_valid[%0d]", i));
      if (model.q_valid[i] && q_cmd[i] !== model.q_cmd[i]) begin
        fail($sformatf("q_cmd[%0d] %h, expected %h", i, q_cmd[i], model.q_cmd[i]));
      end
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (model.q_valid[i] && model.q_valid[j] && i != j
            && q_older[i][j] !== older_expected(i, j)) begin
          fail($sformatf("q_older[%0d][%0d]", i, j));
        end
      end
    end
  endtask

  // Apply this edge to the model in the order the specification gives
  task automatic update_model();
    bit        apb_exec;
    bit        tap_exec;
    bit        err;
    bit [31:0] rdata;
    bit [QUEUE_DEPTH-1:0] valid_before;
    apb_exec = psel && penable && !pready;
    tap_exec = tap_pend && !apb_exec;
    for (int i = 0; i < QUEUE_DEPTH; i++) valid_before[i] = model.q_valid[i];

    for (int p = 0; p < NUM_PART; p++) inputs.part_status[p] = part_status[p];
    for (int p = 0; p < NUM_PART; p++) inputs.part_tokens[p] = part_tokens[p];
    inputs.pwr_status  = pwr_status;
    inputs.ring_head   = ring_head;
    inputs.tap_lock    = tap_lock;

    exp_irq   = model.irq();
    exp_fault = model.fault();

    if (commit_apply) model.commit_apply();

    exp_abort   = 0;
    exp_release = 0;
    exp_ready   = apb_exec;
    exp_tap_done = tap_exec;
    if (apb_exec) begin
      last_exec_cycle = cycle;
      if (tap_lock) begin
        exp_err   = 1;
        exp_rdata = '0;
      end else begin
        err = model.access(pwrite, int'(paddr), pwdata, pstrb, q_inflight, q_remove,
                           int'(q_remove_idx), rdata);
        exp_err     = err;
        exp_rdata   = (err || pwrite) ? '0 : rdata;
        exp_abort   = model.abort_pulse;
        exp_release = model.release_pulse;
        exp_part    = model.pulse_part;
      end
    end else if (tap_exec) begin
      err = model.access(tap_wr_q, tap_addr_q, tap_wdata_q, 4'hF, q_inflight, q_remove,
                         int'(q_remove_idx), rdata);
      exp_tap_rdata = (err || tap_wr_q) ? '0 : rdata;
      exp_abort     = model.abort_pulse;
      exp_release   = model.release_pulse;
      exp_part      = model.pulse_part;
    end
    if (tap_req) begin
      tap_wr_q    = tap_write;
      tap_addr_q  = int'(tap_addr);
      tap_wdata_q = tap_wdata;
    end
    tap_pend = (tap_pend && !tap_exec) || tap_req;

    if (q_remove) model.remove(int'(q_remove_idx));
    model.hw_set(events, 1'b0, unverified);

    exp_alloc = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (model.q_valid[i] && !valid_before[i]) exp_alloc[i] = 1;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.reset();
      tap_pend      = 0;
      exp_ready     = 0;
      exp_tap_done  = 0;
      exp_abort     = 0;
      exp_release   = 0;
      exp_irq       = 0;
      exp_fault     = 0;
      exp_alloc     = '0;
    end else begin
      compare_outputs();
      update_model();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Sampled once the edge has settled, so that a reset asserted at the same
  // edge, as at time zero, has acted
  always @(posedge clk) begin
    #0.01;
    if (!rst_n && pready === 1'b1) fail("pready high in reset");
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================

  task automatic apb(input bit write, input int addr, input bit [31:0] wdata = '0,
                     input bit [3:0] strb = 4'hF);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    last_rdata = prdata;
    last_err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(int addr, bit [31:0] wdata, bit [3:0] strb = 4'hF, int expect_err = -1);
    apb(1, addr, wdata, strb);
    if (expect_err >= 0 && last_err !== expect_err[0]) begin
      fail($sformatf("write %03h: PSLVERR %0b, expected %0d", addr, last_err, expect_err));
    end
  endtask

  task automatic apb_read(int addr, output bit [31:0] data, input int expect_err = -1);
    apb(0, addr);
    data = last_rdata;
    if (expect_err >= 0 && last_err !== expect_err[0]) begin
      fail($sformatf("read %03h: PSLVERR %0b, expected %0d", addr, last_err, expect_err));
    end
  endtask

  // Starts a transfer so that it executes at the rising edge ending cycle c
  task automatic apb_at(input longint exec_cycle, input bit write, input int addr,
                        input bit [31:0] wdata);
    @(negedge clk);
    if (cycle > exec_cycle - 2) fail("apb_at: target cycle already passed");
    while (cycle < exec_cycle - 2) @(negedge clk);
    apb(write, addr, wdata, 4'hF);
    if (last_exec_cycle != exec_cycle) fail("apb_at: transfer missed its cycle");
  endtask

  task automatic drain_queue();
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (q_valid[i]) begin
        @(negedge clk);
        q_remove     = 1'b1;
        q_remove_idx = 4'(i);
        @(negedge clk);
        q_remove = 1'b0;
      end
    end
  endtask

  // Returns at the falling edge before the rising edge that executes the
  // transfer now in its setup phase
  task automatic wait_exec_cycle();
    do @(posedge clk); while (!(psel && !penable));
    @(negedge clk);
  endtask

  task automatic idle(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit [31:0] push_word(int part, int mode, int div, int kind = 0,
                                          int launch = 0);
    return (32'(div) << 16) | (32'(launch) << 13) | (32'(kind) << 12) | (32'(mode) << 8)
           | 32'(part);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    bit [31:0] d;
    int        addrs[$];
    foreach (model.acc[a]) addrs.push_back(a);
    foreach (addrs[k]) begin
      apb_read(addrs[k], d, 0);
      if (model.acc[addrs[k]] != ACC_WO && model.acc[addrs[k]] != ACC_RO && d !== model.rstv[addrs[k]]) begin
        fail($sformatf("reset value of %03h: %08h, expected %08h", addrs[k], d, model.rstv[addrs[k]]));
      end
    end
    apb_read(ID, d, 0);
    if (d !== 32'h4C48_5342) fail("ID");
    apb_read(VERSION, d, 0);
    if (d !== 32'h0001_0002) fail("VERSION");
  endtask

  task automatic test_access();
    bit [31:0] d;
    int        addrs[$];
    foreach (model.acc[a]) addrs.push_back(a);
    repeat (3) begin
      foreach (addrs[k]) begin
        int a = addrs[k];
        case (model.acc[a])
          ACC_RW: begin
            bit [31:0] v = $urandom();
            bit [3:0]  s = 4'($urandom());
            if (a >= PERIOD && a < PERIOD + 4 * NUM_PART) begin
              v[31] = 1'b1;
              s[3]  = 1'b1;
            end
            if (a >= TEMPLATE_CMD && a < TEMPLATE_CMD + 4 * NUM_PART) begin
              v[20:16] = 5'(4 + $urandom_range(0, 12));
              s[2] = 1'b1;
            end
            apb_write(a, v, s, 0);
            apb_read(a, d, 0);
          end
          ACC_RO: begin
            apb_write(a, $urandom(), 4'hF, 1);
          end
          ACC_WO: begin
            apb_read(a, d, 0);
            if (d !== 0) fail("WO read");
          end
          default: ;
        endcase
      end
    end

    for (int p = 0; p < NUM_PART; p++) apb_write(PERIOD + 4 * p, 0, 4'hF, 0);

    // Held tokens of each partition
    @(negedge clk);
    for (int p = 0; p < NUM_PART; p++) part_tokens[p] = COST_W'($urandom());
    for (int p = 0; p < NUM_PART; p++) begin
      apb_read(PART_TOKENS + 4 * p, d, 0);
      if (d !== 32'(part_tokens[p])) fail($sformatf("PART_TOKENS[%0d] %08h", p, d));
    end

    // Unmapped addresses, with byte address bits 1:0 ignored
    repeat (300) begin
      int a = $urandom_range(0, 4095);
      if (model.mapped(a & ~3)) begin
        if (model.acc[a & ~3] == ACC_RO) apb_write(a, $urandom(), 4'hF, 1);
        else apb_read(a, d, 0);
        continue;
      end
      apb_write(a, $urandom(), 4'hF, 1);
      apb_read(a, d, 1);
      if (d !== 0) fail("unmapped read data");
    end

    // Template divider out of range
    apb_write(TEMPLATE_CMD + 4 * 3, push_word(0, 1, 3), 4'hF, 1);
    apb_write(TEMPLATE_CMD + 4 * 3, push_word(0, 1, 17), 4'hF, 1);
    apb_write(TEMPLATE_CMD + 4 * 3, push_word(0, 2, 4), 4'hF, 0);
  endtask

  task automatic test_w1c();
    bit [31:0] d;
    apb_write(IRQ_ENABLE, 32'hFF);
    apb_write(FAULT_ENABLE, 32'h0);
    @(negedge clk);
    events = '0;
    events.session_done = 1'b1;
    events.axi_error    = 1'b1;
    @(negedge clk);
    events = '0;
    idle(3);
    if (irq !== 1'b1) fail("irq after session_done");
    if (fault !== 1'b0) fail("fault with enable off");
    apb_read(IRQ_STATUS, d, 0);
    if (d[0] !== 1'b1) fail("session_done sticky");
    apb_write(FAULT_ENABLE, 32'h1);
    idle(2);
    if (fault !== 1'b1) fail("fault after enable");

    // Clear and set in the same cycle: the set wins
    fork
      apb_write(IRQ_STATUS, 32'h1, 4'hF, 0);
      begin
        wait_exec_cycle();
        events.session_done = 1'b1;
        @(negedge clk);
        events = '0;
      end
    join
    apb_read(IRQ_STATUS, d, 0);
    if (d[0] !== 1'b1) fail("same-cycle set lost against clear");

    // A clear without a set
    apb_write(IRQ_STATUS, 32'h1, 4'hE, 0);
    apb_read(IRQ_STATUS, d, 0);
    if (d[0] !== 1'b1) fail("clear with byte strobe off");
    apb_write(IRQ_STATUS, 32'hFF, 4'h1, 0);
    apb_write(FAULT_STATUS, 32'hF, 4'h1, 0);
    apb_read(IRQ_STATUS, d, 0);
    if (d !== 0) fail("IRQ_STATUS clear");
    idle(3);
    if (irq !== 1'b0 || fault !== 1'b0) fail("irq/fault after clear");

    // A record written raises RECORD_WRITTEN, bit 8, in its own byte lane
    apb_write(IRQ_ENABLE, 32'h100, 4'hF, 0);
    @(negedge clk);
    events = '0;
    events.record_written = 1'b1;
    @(negedge clk);
    events = '0;
    idle(3);
    if (irq !== 1'b1) fail("irq after record_written");
    apb_read(IRQ_STATUS, d, 0);
    if (d !== 32'h100) fail($sformatf("IRQ_STATUS %08h after record_written", d));
    apb_write(IRQ_STATUS, 32'h100, 4'h1, 0);
    apb_read(IRQ_STATUS, d, 0);
    if (d[8] !== 1'b1) fail("RECORD_WRITTEN cleared with byte lane 1 off");
    apb_write(IRQ_STATUS, 32'h100, 4'h2, 0);
    apb_read(IRQ_STATUS, d, 0);
    if (d !== 0) fail("RECORD_WRITTEN clear");
    apb_write(IRQ_ENABLE, 32'hFF, 4'hF, 0);

    // Random event traffic against random clears
    repeat (300) begin
      fork
        begin
          case ($urandom_range(0, 2))
            0:       apb_write(IRQ_STATUS, $urandom(), 4'($urandom()), 0);
            1:       apb_write(FAULT_STATUS, $urandom(), 4'($urandom()), 0);
            default: apb_write(UNVERIFIED, $urandom(), 4'($urandom()), 0);
          endcase
        end
        begin
          @(negedge clk);
          events = lhs_events_t'(11'($urandom() & $urandom()));
          if ($urandom_range(0, 3) == 0) unverified = NUM_PART'(1) << $urandom_range(0, NUM_PART - 1);
          @(negedge clk);
          events     = '0;
          unverified = '0;
        end
      join
      if ($urandom_range(0, 3) == 0) apb_write(IRQ_ENABLE, $urandom());
      if ($urandom_range(0, 3) == 0) apb_write(FAULT_ENABLE, $urandom());
    end
  endtask

  // One-cycle set of the UNVERIFIED bits in mask, at the next falling edge
  task automatic pulse_unverified(bit [NUM_PART-1:0] mask);
    @(negedge clk);
    unverified = mask;
    @(negedge clk);
    unverified = '0;
  endtask

  // Reset held for a few cycles, released at a falling edge
  task automatic central_reset();
    @(negedge clk);
    rst_n = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The first transfer after a reset, its setup in the first cycle after
  // the release. A set pulse can be placed on its execution edge.
  task automatic first_access(bit write, int addr, bit [31:0] wdata,
                              bit [NUM_PART-1:0] set_at_exec, output bit [31:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    unverified = set_at_exec;
    @(posedge clk);
    if (pready === 1'b1) fail("first access answered before its execution edge");
    @(negedge clk);
    unverified = '0;
    while (pready !== 1'b1) @(negedge clk);
    data = prdata;
    if (pslverr !== 1'b0) fail($sformatf("first access to %03h after reset: PSLVERR", addr));
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_unverified();
    bit [31:0] d;
    bit [31:0] expected;

    // Set by hardware, one partition and several at once
    apb_write(UNVERIFIED, 32'hFFFF_FFFF, 4'hF, 0);
    apb_write(IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, 0);
    apb_write(IRQ_ENABLE, 32'h200, 4'hF, 0);
    apb_read(UNVERIFIED, d, 0);
    if (d !== 0) fail("UNVERIFIED not 0 before any set");
    pulse_unverified(NUM_PART'(1) << 5);
    idle(2);
    if (irq !== 1'b1) fail("irq after an unverified set");
    apb_read(UNVERIFIED, d, 0);
    if (d !== 32'h0000_0020) fail($sformatf("UNVERIFIED %08h after set of 5", d));
    apb_read(IRQ_STATUS, d, 0);
    if (d !== 32'h0000_0200) fail($sformatf("IRQ_STATUS %08h after set of 5", d));
    pulse_unverified((NUM_PART'(1) << 23) | NUM_PART'(1));
    apb_read(UNVERIFIED, d, 0);
    if (d !== 32'h0080_0021) fail($sformatf("UNVERIFIED %08h after sets of 0 and 23", d));

    // Write 1 to clear, per byte lane
    apb_write(UNVERIFIED, 32'hFFFF_FFFF, 4'h6, 0);
    apb_read(UNVERIFIED, d, 0);
    if (d !== 32'h0000_0021) fail($sformatf("UNVERIFIED %08h after clear of lanes 1 and 2", d));
    apb_write(UNVERIFIED, 32'h0000_0020, 4'hF, 0);
    apb_read(UNVERIFIED, d, 0);
    if (d !== 32'h0000_0001) fail($sformatf("UNVERIFIED %08h after clear of bit 5", d));

    // The interrupt cause stays until cleared itself, and each new set
    // raises it again, also for a partition whose bit is already set
    apb_write(IRQ_STATUS, 32'h200, 4'hF, 0);
    idle(2);
    if (irq !== 1'b0) fail("irq after the cause is cleared");
    pulse_unverified(NUM_PART'(1));
    idle(2);
    if (irq !== 1'b1) fail("irq after a set of a bit already set");
    apb_read(IRQ_STATUS, d, 0);
    if (d !== 32'h0000_0200) fail($sformatf("IRQ_STATUS %08h after a repeated set", d));

    // The enable masks the output but not the cause
    apb_write(IRQ_ENABLE, 32'h1FF, 4'hF, 0);
    idle(2);
    if (irq !== 1'b0) fail("irq with UNVERIFIED_REPAIR disabled");
    apb_write(IRQ_ENABLE, 32'h200, 4'h2, 0);
    idle(2);
    if (irq !== 1'b1) fail("irq after UNVERIFIED_REPAIR is enabled");
    apb_write(IRQ_STATUS, 32'h200, 4'hF, 0);

    // A set and a clear of one bit at the same edge: the set wins, while a
    // bit cleared alone at that edge clears
    fork
      apb_write(UNVERIFIED, 32'h0000_0081, 4'hF, 0);
      begin
        wait_exec_cycle();
        unverified = NUM_PART'(1) << 7;
        @(negedge clk);
        unverified = '0;
      end
    join
    apb_read(UNVERIFIED, d, 0);
    if (d !== 32'h0000_0080) fail($sformatf("UNVERIFIED %08h after set and clear at one edge", d));
    apb_read(IRQ_STATUS, d, 0);
    if (d[9] !== 1'b1) fail("UNVERIFIED_REPAIR not set by a set at a clearing edge");

    // Random sets against random clears, checked by the model every cycle
    repeat (200) begin
      fork
        apb_write(UNVERIFIED, $urandom(), 4'($urandom()), 0);
        begin
          idle($urandom_range(0, 3));
          pulse_unverified(NUM_PART'($urandom() & $urandom()));
        end
      join
      if ($urandom_range(0, 3) == 0) apb_write(IRQ_STATUS, $urandom(), 4'($urandom()), 0);
    end

    // A central reset clears every bit. The first access after it reads 0.
    pulse_unverified(NUM_PART'('h00F0_0F0F));
    central_reset();
    first_access(0, UNVERIFIED, '0, '0, d);
    if (d !== 0) fail($sformatf("first read of UNVERIFIED after reset %08h", d));
    apb_read(IRQ_STATUS, d, 0);
    if (d !== 0) fail($sformatf("IRQ_STATUS %08h after reset", d));

    // A first access that clears, with a set of partition 3 at its edge
    pulse_unverified(NUM_PART'('h0000_0F00));
    central_reset();
    first_access(1, UNVERIFIED, 32'hFFFF_FFFF, NUM_PART'(1) << 3, d);
    apb_read(UNVERIFIED, d, 0);
    expected = 32'h0000_0008;
    if (d !== expected) fail($sformatf("UNVERIFIED %08h after the first access, expected %08h", d,
                                       expected));
    apb_read(IRQ_STATUS, d, 0);
    if (d !== 32'h0000_0200) fail($sformatf("IRQ_STATUS %08h after the first access", d));
    apb_write(UNVERIFIED, 32'hFFFF_FFFF, 4'hF, 0);
    apb_write(IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, 0);
  endtask

  task automatic test_queue();
    bit [31:0] d;
    // Invalid pushes
    apb_write(CMD_PUSH, push_word(24, 0, 8), 4'hF, 1);
    apb_write(CMD_PUSH, push_word(31, 0, 8), 4'hF, 1);
    apb_write(CMD_PUSH, push_word(3, 0, 3), 4'hF, 1);
    apb_write(CMD_PUSH, push_word(3, 0, 17), 4'hF, 1);
    apb_write(CMD_PUSH, push_word(3, 0, 8), 4'h3, 1);
    apb_read(IRQ_STATUS, d, 0);
    if (d[6] !== 1'b1) fail("PUSH_REFUSED not set");
    apb_write(IRQ_STATUS, 32'h40);

    // Fill the queue
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      apb_write(CMD_ADDR, 32'h1000_0000 + 32'(i) * 64 + 32'h3F);
      apb_write(CMD_PUSH, push_word(i % NUM_PART, i % 4, 4 + i % 13), 4'hF, 0);
    end
    apb_read(QUEUE_STATUS, d, 0);
    if (d[8] !== 1'b1 || d[4:0] !== 5'd16) fail("queue not full");
    apb_write(CMD_PUSH, push_word(20, 0, 8), 4'hF, 1);
    apb_read(IRQ_STATUS, d, 0);
    if (d[6] !== 1'b1) fail("PUSH_REFUSED on full queue");

    // Removal by index frees the slot; the next push takes the lowest free slot
    @(negedge clk);
    q_remove     = 1'b1;
    q_remove_idx = 4'd5;
    @(negedge clk);
    q_remove     = 1'b0;
    q_remove_idx = 4'd9;
    q_remove     = 1'b1;
    @(negedge clk);
    q_remove     = 1'b0;
    apb_write(CMD_PUSH, push_word(21, 3, 16), 4'hF, 0);
    if (q_valid[5] !== 1'b1 || q_cmd[5].part !== 5'd21) fail("push did not take lowest free slot");

    // Cancel: an in-flight entry blocks the cancel
    @(negedge clk);
    inflight_tb = '0;
    inflight_tb[2] = 1'b1;
    apb_write(CMD_CANCEL, 32'd2, 4'hF, 1);
    if (q_valid[2] !== 1'b1) fail("in-flight entry cancelled");
    apb_write(CMD_CANCEL, 32'd3, 4'hF, 0);
    if (q_valid[3] !== 1'b0) fail("cancel did not remove");
    apb_write(CMD_CANCEL, 32'd23, 4'hF, 0);
    apb_write(CMD_CANCEL, 32'd24, 4'hF, 1);
    @(negedge clk);
    inflight_tb = '0;

    // Removal of the cancelled partition's entry in the same cycle blocks the cancel
    apb_write(CMD_PUSH, push_word(7, 0, 8), 4'hF, 0);
    begin
      int idx = -1;
      for (int i = 0; i < QUEUE_DEPTH; i++) if (q_valid[i] && q_cmd[i].part == 5'd7) idx = i;
      fork
        apb_write(CMD_CANCEL, 32'd7, 4'hF, 1);
        begin
          wait_exec_cycle();
          q_remove     = 1'b1;
          q_remove_idx = 4'(idx);
          @(negedge clk);
          q_remove = 1'b0;
        end
      join
    end

    // Random push, cancel, removal and in-flight traffic
    repeat (600) begin
      int r = $urandom_range(0, 9);
      fork
        begin
          if (r < 5) begin
            apb_write(CMD_ADDR, $urandom());
            apb_write(CMD_PUSH, push_word($urandom_range(0, 25), $urandom_range(0, 3),
                                          $urandom_range(3, 17), $urandom_range(0, 1),
                                          $urandom_range(0, 1)), 4'hF);
          end else if (r < 7) begin
            apb_write(CMD_CANCEL, $urandom_range(0, 24));
          end else if (r < 8) begin
            apb_write(ABORT, $urandom_range(0, 25));
          end else begin
            apb_write(RELEASE, $urandom_range(0, 25));
          end
        end
        begin
          @(negedge clk);
          inflight_tb = '0;
          for (int i = 0; i < QUEUE_DEPTH; i++) begin
            if (q_valid[i] && $urandom_range(0, 3) == 0) inflight_tb[i] = 1'b1;
          end
          if ($urandom_range(0, 2) == 0) begin
            int k = $urandom_range(0, QUEUE_DEPTH - 1);
            if (q_valid[k]) begin
              q_remove     = 1'b1;
              q_remove_idx = 4'(k);
            end
          end
          @(negedge clk);
          q_remove = 1'b0;
        end
      join
    end
    inflight_tb = '0;
  endtask

  // Expiry edges of a timer written at edge w and stopped at edge s
  function automatic int expiries(longint w, longint s, int n);
    int count = 0;
    for (longint t = w + 1 + n; t < s; t += n) count++;
    return count;
  endfunction

  task automatic test_periodic();
    bit [31:0] d;
    longint    w0;
    longint    w1;
    longint    s0;
    longint    s1;
    int        e0;
    int        e1;
    int        merged_expect;
    inflight_tb = '0;
    drain_queue();
    triggers_on = 1;
    foreach (trigger_inserts[p]) trigger_inserts[p] = 0;

    // Templates
    apb_write(TEMPLATE_CMD + 4 * 4, push_word(0, 2, 6), 4'hF, 0);
    apb_write(TEMPLATE_ADR + 4 * 4, 32'h2000_0040, 4'hF, 0);
    apb_write(TEMPLATE_CMD + 4 * 9, push_word(0, 1, 12), 4'hF, 0);
    apb_write(TEMPLATE_ADR + 4 * 9, 32'h2000_1000, 4'hF, 0);

    // Partition 4 stays queued: the first trigger inserts, later ones merge
    apb_write(PERIOD + 4 * 4, 32'd40, 4'hF, 0);
    w0 = last_exec_cycle;
    apb_write(PERIOD + 4 * 9, 32'd25, 4'hF, 0);
    w1 = last_exec_cycle;
    idle(400);
    apb_write(PERIOD + 4 * 4, 32'd0, 4'hF, 0);
    s0 = last_exec_cycle;
    apb_write(PERIOD + 4 * 9, 32'd0, 4'hF, 0);
    s1 = last_exec_cycle;
    idle(40);
    e0 = expiries(w0, s0, 40);
    e1 = expiries(w1, s1, 25);
    if (trigger_inserts[4] != 1 || trigger_inserts[9] != 1) begin
      fail($sformatf("trigger inserts %0d/%0d, expected 1/1", trigger_inserts[4], trigger_inserts[9]));
    end
    merged_expect = (e0 - 1) + (e1 - 1);
    model.merged = 16'(merged_expect);
    apb_read(TRIG_MERGED, d, 0);
    if (d != merged_expect) fail($sformatf("TRIG_MERGED %0d, expected %0d", d, merged_expect));

    // Removed at once: every trigger inserts
    foreach (trigger_inserts[p]) trigger_inserts[p] = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (q_valid[i]) begin
        @(negedge clk);
        q_remove = 1'b1;
        q_remove_idx = 4'(i);
        @(negedge clk);
        q_remove = 1'b0;
      end
    end
    fork
      begin
        apb_write(PERIOD + 4 * 4, 32'd30, 4'hF, 0);
        w0 = last_exec_cycle;
        idle(300);
        apb_write(PERIOD + 4 * 4, 32'd0, 4'hF, 0);
        s0 = last_exec_cycle;
        idle(20);
      end
      begin
        repeat (360) begin
          @(negedge clk);
          q_remove = 1'b0;
          for (int i = 0; i < QUEUE_DEPTH; i++) begin
            if (q_valid[i] && !q_alloc[i]) begin
              q_remove = 1'b1;
              q_remove_idx = 4'(i);
            end
          end
        end
        @(negedge clk);
        q_remove = 1'b0;
      end
    join
    e0 = expiries(w0, s0, 30);
    if (trigger_inserts[4] != e0) fail($sformatf("inserts %0d, expected %0d", trigger_inserts[4], e0));
    apb_read(TRIG_MERGED, d, 0);

    // Full queue: triggers are dropped and counted
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (!q_valid[i]) apb_write(CMD_PUSH, push_word(10 + i % 8, 0, 8), 4'hF, 0);
    end
    apb_write(IRQ_STATUS, 32'hFF);
    apb_write(PERIOD + 4 * 4, 32'd20, 4'hF, 0);
    w0 = last_exec_cycle;
    idle(100);
    apb_write(PERIOD + 4 * 4, 32'd0, 4'hF, 0);
    s0 = last_exec_cycle;
    idle(20);
    e0 = expiries(w0, s0, 20);
    model.dropped = 16'(e0);
    apb_read(TRIG_DROPPED, d, 0);
    if (d != e0) fail($sformatf("TRIG_DROPPED %0d, expected %0d", d, e0));
    model.value[IRQ_STATUS][7] = 1'b1;
    apb_read(IRQ_STATUS, d, 0);
    if (d[7] !== 1'b1) fail("TRIGGER_DROPPED status");

    // One slot left: a push and a trigger in the same cycle, push wins
    @(negedge clk);
    q_remove = 1'b1;
    q_remove_idx = 4'd6;
    @(negedge clk);
    q_remove = 1'b0;
    apb_write(PERIOD + 4 * 9, 32'd50, 4'hF, 0);
    w1 = last_exec_cycle;
    // First expiry latched at w1 + 51; a lone trigger enters the queue two edges later
    apb_at(w1 + 51 + 2, 1, CMD_PUSH, push_word(17, 0, 8));
    if (last_err !== 1'b0) fail("push refused in the trigger cycle");
    if (q_cmd[6].part !== 5'd17) fail("push did not take the last slot");
    apb_write(PERIOD + 4 * 9, 32'd0, 4'hF, 0);
    idle(10);
    model.dropped = model.dropped + 1;
    apb_read(TRIG_DROPPED, d, 0);

    // Same partition in the same cycle: the trigger merges into the push
    @(negedge clk);
    q_remove = 1'b1;
    q_remove_idx = 4'd6;
    @(negedge clk);
    q_remove = 1'b0;
    apb_write(PERIOD + 4 * 9, 32'd50, 4'hF, 0);
    w1 = last_exec_cycle;
    apb_at(w1 + 51 + 2, 1, CMD_PUSH, push_word(9, 0, 8));
    apb_write(PERIOD + 4 * 9, 32'd0, 4'hF, 0);
    idle(10);
    model.merged = model.merged + 1;
    apb_read(TRIG_MERGED, d, 0);
    apb_read(TRIG_DROPPED, d, 0);

    // Two entries free: the push and the trigger both enter, the push older
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      q_remove = 1'b1;
      q_remove_idx = 4'(3 + 6 * k);
      @(negedge clk);
      q_remove = 1'b0;
    end
    apb_write(PERIOD + 4 * 4, 32'd50, 4'hF, 0);
    w1 = last_exec_cycle;
    apb_at(w1 + 51 + 2, 1, CMD_PUSH, push_word(18, 0, 8));
    apb_write(PERIOD + 4 * 4, 32'd0, 4'hF, 0);
    idle(4);
    if (q_valid[3] !== 1'b1 || q_cmd[3].part !== 5'd18 || q_valid[9] !== 1'b1 || q_cmd[9].part !== 5'd4
        || q_older[3][9] !== 1'b1) begin
      fail("push and trigger in the same cycle with two entries free");
    end
    apb_write(IRQ_STATUS, 32'h3FF);
    model.value[IRQ_STATUS] = '0;
    idle(3);
    triggers_on = 0;
  endtask

  // Removes every queued entry of a partition, one per cycle
  task automatic remove_part(int part);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (q_valid[i] && int'(q_cmd[i].part) == part) begin
        @(negedge clk);
        q_remove     = 1'b1;
        q_remove_idx = 4'(i);
        @(negedge clk);
        q_remove = 1'b0;
      end
    end
  endtask

  function automatic int queued(int part, int kind);
    int count = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (q_valid[i] && int'(q_cmd[i].part) == part && int'(q_cmd[i].kind) == kind) count++;
    end
    return count;
  endfunction

  task automatic test_kind();
    bit [31:0] d;
    longint    w0;
    longint    w1;
    longint    s0;
    longint    s1;
    int        e0;
    int        e1;
    int        inserts;
    inflight_tb = '0;
    drain_queue();
    triggers_on = 1;
    foreach (trigger_inserts[p]) trigger_inserts[p] = 0;

    // KIND of a push and of a template
    apb_write(CMD_PUSH, push_word(4, 1, 8, 0), 4'hF, 0);
    apb_write(CMD_PUSH, push_word(9, 2, 6, 1), 4'hF, 0);
    if (queued(4, 0) != 1 || queued(9, 1) != 1) fail("pushed kinds");
    apb_write(TEMPLATE_CMD + 4 * 4, push_word(0, 3, 12, 1), 4'hF, 0);
    apb_read(TEMPLATE_CMD + 4 * 4, d, 0);
    if (d !== push_word(0, 3, 12, 1)) fail($sformatf("TEMPLATE_CMD %08h with KIND", d));
    apb_write(TEMPLATE_ADR + 4 * 4, 32'h3000_0040, 4'hF, 0);
    apb_write(TEMPLATE_CMD + 4 * 9, push_word(0, 0, 16, 0), 4'hF, 0);
    apb_write(TEMPLATE_ADR + 4 * 9, 32'h3000_0080, 4'hF, 0);

    // Each partition holds a command of the other kind, so its first trigger
    // inserts and the later ones merge into that entry (MBS-9)
    apb_write(PERIOD + 4 * 4, 32'd40, 4'hF, 0);
    w0 = last_exec_cycle;
    apb_write(PERIOD + 4 * 9, 32'd25, 4'hF, 0);
    w1 = last_exec_cycle;
    idle(400);
    apb_write(PERIOD + 4 * 4, 32'd0, 4'hF, 0);
    s0 = last_exec_cycle;
    apb_write(PERIOD + 4 * 9, 32'd0, 4'hF, 0);
    s1 = last_exec_cycle;
    idle(40);
    e0 = expiries(w0, s0, 40);
    e1 = expiries(w1, s1, 25);
    if (trigger_inserts[4] != 1 || trigger_inserts[9] != 1) begin
      fail($sformatf("trigger inserts %0d/%0d beside the other kind, expected 1/1",
                     trigger_inserts[4], trigger_inserts[9]));
    end
    if (queued(4, 0) != 1 || queued(4, 1) != 1 || queued(9, 0) != 1 || queued(9, 1) != 1) begin
      fail("each partition should hold one command of each kind");
    end
    model.merged = 16'(model.merged + (e0 - 1) + (e1 - 1));
    apb_read(TRIG_MERGED, d, 0);

    // A push at the trigger's edge of the other kind stays apart, and the
    // push is the older of the two
    remove_part(4);
    remove_part(9);
    apb_write(PERIOD + 4 * 4, 32'd50, 4'hF, 0);
    w1 = last_exec_cycle;
    inserts = trigger_inserts[4];
    apb_at(w1 + 51 + 2, 1, CMD_PUSH, push_word(4, 0, 8, 0));
    apb_write(PERIOD + 4 * 4, 32'd0, 4'hF, 0);
    idle(4);
    if (trigger_inserts[4] != inserts + 1 || queued(4, 0) != 1 || queued(4, 1) != 1) begin
      fail("push and trigger of different kinds at the same edge");
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (q_valid[i] && q_valid[j] && q_cmd[i].part == 5'd4 && q_cmd[j].part == 5'd4
            && q_cmd[i].kind == KIND_LOGIC && q_cmd[j].kind == KIND_MEMORY && q_older[i][j] !== 1'b1) begin
          fail("push not older than the trigger of the same edge");
        end
      end
    end
    apb_read(TRIG_MERGED, d, 0);

    // A push of the same kind at the trigger's edge takes the trigger
    remove_part(4);
    apb_write(PERIOD + 4 * 4, 32'd50, 4'hF, 0);
    w1 = last_exec_cycle;
    inserts = trigger_inserts[4];
    apb_at(w1 + 51 + 2, 1, CMD_PUSH, push_word(4, 2, 5, 1));
    apb_write(PERIOD + 4 * 4, 32'd0, 4'hF, 0);
    idle(4);
    if (trigger_inserts[4] != inserts || queued(4, 1) != 1 || queued(4, 0) != 0) begin
      fail("trigger not merged into a push of its kind at the same edge");
    end
    model.merged = model.merged + 1;
    apb_read(TRIG_MERGED, d, 0);

    drain_queue();
    idle(3);
    triggers_on = 0;
  endtask

  function automatic int queued_launch(int part, int kind, int launch);
    int count = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (q_valid[i] && int'(q_cmd[i].part) == part && int'(q_cmd[i].kind) == kind
          && int'(q_cmd[i].launch) == launch) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic test_launch();
    bit [31:0] d;
    longint    w[4];
    longint    s[4];
    int        e[4];
    int        parts[4] = '{6, 7, 11, 12};
    int        periods[4] = '{40, 25, 30, 35};
    int        inserts;
    inflight_tb = '0;
    drain_queue();
    triggers_on = 1;
    foreach (trigger_inserts[p]) trigger_inserts[p] = 0;

    // LAUNCH of a push, kept for a logic command and stored as 0 for a memory command
    apb_write(CMD_PUSH, push_word(6, 1, 8, 0, 1), 4'hF, 0);
    apb_write(CMD_PUSH, push_word(7, 2, 5, 0, 0), 4'hF, 0);
    apb_write(CMD_PUSH, push_word(11, 0, 9, 1, 1), 4'hF, 0);
    apb_write(CMD_PUSH, push_word(12, 3, 4, 1, 0), 4'hF, 0);
    if (queued_launch(6, 0, 1) != 1 || queued_launch(7, 0, 0) != 1) fail("logic push LAUNCH");
    if (queued_launch(11, 1, 0) != 1 || queued_launch(12, 1, 0) != 1) fail("memory push LAUNCH");

    // Template LAUNCH, read back as written for logic and as 0 with KIND set
    apb_write(TEMPLATE_CMD + 4 * 6, push_word(0, 2, 10, 0, 0), 4'hF, 0);
    apb_write(TEMPLATE_CMD + 4 * 7, push_word(0, 1, 14, 0, 1), 4'hF, 0);
    apb_read(TEMPLATE_CMD + 4 * 7, d, 0);
    if (d !== push_word(0, 1, 14, 0, 1)) fail($sformatf("TEMPLATE_CMD %08h with LAUNCH", d));
    apb_write(TEMPLATE_CMD + 4 * 11, push_word(0, 0, 16, 1, 1), 4'hF, 0);
    apb_read(TEMPLATE_CMD + 4 * 11, d, 0);
    if (d !== push_word(0, 0, 16, 1, 0)) begin
      fail($sformatf("TEMPLATE_CMD %08h with KIND and LAUNCH written", d));
    end
    apb_write(TEMPLATE_CMD + 4 * 12, push_word(0, 0, 16, 0, 1), 4'hF, 0);
    apb_write(TEMPLATE_CMD + 4 * 12, push_word(0, 3, 0, 1, 1), 4'h2, 0);
    apb_read(TEMPLATE_CMD + 4 * 12, d, 0);
    if (d !== push_word(0, 3, 16, 1, 0)) begin
      fail($sformatf("TEMPLATE_CMD %08h after a byte-lane write of KIND and LAUNCH", d));
    end
    for (int k = 0; k < 4; k++) begin
      apb_write(TEMPLATE_ADR + 4 * parts[k], 32'h4000_0000 + 32'(k) * 64, 4'hF, 0);
    end

    // A LOC template beside a queued LOS command, and the reverse, insert
    // once and merge afterwards into their own entry. A memory template
    // written with LAUNCH merges into the queued memory command (LS2).
    for (int k = 0; k < 4; k++) begin
      apb_write(PERIOD + 4 * parts[k], 32'(periods[k]), 4'hF, 0);
      w[k] = last_exec_cycle;
    end
    idle(400);
    for (int k = 0; k < 4; k++) begin
      apb_write(PERIOD + 4 * parts[k], 32'd0, 4'hF, 0);
      s[k] = last_exec_cycle;
    end
    idle(40);
    for (int k = 0; k < 4; k++) e[k] = expiries(w[k], s[k], periods[k]);
    if (trigger_inserts[6] != 1 || trigger_inserts[7] != 1) begin
      fail($sformatf("trigger inserts %0d/%0d beside the other launch kind, expected 1/1",
                     trigger_inserts[6], trigger_inserts[7]));
    end
    if (queued_launch(6, 0, 0) != 1 || queued_launch(6, 0, 1) != 1
        || queued_launch(7, 0, 0) != 1 || queued_launch(7, 0, 1) != 1) begin
      fail("partitions 6 and 7 should hold one LOC and one LOS command");
    end
    if (trigger_inserts[11] != 0 || trigger_inserts[12] != 0
        || queued_launch(11, 1, 0) != 1 || queued_launch(12, 1, 0) != 1) begin
      fail($sformatf("memory triggers inserted %0d/%0d, expected every one merged",
                     trigger_inserts[11], trigger_inserts[12]));
    end
    model.merged = 16'(model.merged + (e[0] - 1) + (e[1] - 1) + e[2] + e[3]);
    apb_read(TRIG_MERGED, d, 0);

    // A push of the other launch kind at the trigger's edge stays apart and is
    // the older entry
    remove_part(6);
    apb_write(PERIOD + 4 * 6, 32'd50, 4'hF, 0);
    w[0] = last_exec_cycle;
    inserts = trigger_inserts[6];
    apb_at(w[0] + 51 + 2, 1, CMD_PUSH, push_word(6, 2, 10, 0, 1));
    apb_write(PERIOD + 4 * 6, 32'd0, 4'hF, 0);
    idle(4);
    if (trigger_inserts[6] != inserts + 1 || queued_launch(6, 0, 0) != 1
        || queued_launch(6, 0, 1) != 1) begin
      fail("push and trigger of different launch kinds at the same edge");
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (q_valid[i] && q_valid[j] && q_cmd[i].part == 5'd6 && q_cmd[j].part == 5'd6
            && q_cmd[i].launch == LAUNCH_LOS && q_cmd[j].launch == LAUNCH_LOC
            && q_older[i][j] !== 1'b1) begin
          fail("push not older than the trigger of the same edge");
        end
      end
    end
    apb_read(TRIG_MERGED, d, 0);

    // A memory push written with LAUNCH at the edge of a memory trigger merges
    remove_part(11);
    apb_write(PERIOD + 4 * 11, 32'd50, 4'hF, 0);
    w[0] = last_exec_cycle;
    inserts = trigger_inserts[11];
    apb_at(w[0] + 51 + 2, 1, CMD_PUSH, push_word(11, 1, 7, 1, 1));
    apb_write(PERIOD + 4 * 11, 32'd0, 4'hF, 0);
    idle(4);
    if (trigger_inserts[11] != inserts || queued_launch(11, 1, 0) != 1) begin
      fail("memory trigger not merged into a memory push at the same edge");
    end
    model.merged = model.merged + 1;
    apb_read(TRIG_MERGED, d, 0);

    drain_queue();
    idle(3);
    triggers_on = 0;
  endtask

  // Starts the timers of parts one APB write apart, stops them hold cycles
  // later and returns their expiries by REG-13
  task automatic run_timers(input int parts[$], input int periods[$], input int hold,
                            output int total);
    longint written[$];
    total = 0;
    foreach (parts[k]) begin
      apb_write(PERIOD + 4 * parts[k], 32'(periods[k]), 4'hF, 0);
      written.push_back(last_exec_cycle);
    end
    idle(hold);
    foreach (parts[k]) begin
      apb_write(PERIOD + 4 * parts[k], 32'd0, 4'hF, 0);
      total += expiries(written[k], last_exec_cycle, periods[k]);
    end
    idle(30);
  endtask

  function automatic int all_inserts();
    int count = 0;
    foreach (trigger_inserts[p]) count += trigger_inserts[p];
    return count;
  endfunction

  // Trigger counters as last read, for the sum of one case
  int merged_seen;
  int dropped_seen;

  // Reads both trigger counters against their expected values and checks
  // that entries, merges and drops add up to the expiries
  task automatic check_trigger_counts(string label, int total, int inserts,
                                      bit [15:0] merged_expect, bit [15:0] dropped_expect);
    bit [31:0] merged;
    bit [31:0] dropped;
    int        merged_step;
    int        dropped_step;
    model.merged  = merged_expect;
    model.dropped = dropped_expect;
    apb_read(TRIG_MERGED, merged, 0);
    apb_read(TRIG_DROPPED, dropped, 0);
    merged_step  = int'(merged[15:0]) - merged_seen;
    dropped_step = int'(dropped[15:0]) - dropped_seen;
    merged_seen  = int'(merged[15:0]);
    dropped_seen = int'(dropped[15:0]);
    $display("merge_many: %s: %0d expiries, %0d entries, TRIG_MERGED +%0d, TRIG_DROPPED +%0d",
             label, total, inserts, merged_step, dropped_step);
    if (merged[15:0] !== merged_expect || dropped[15:0] !== dropped_expect) begin
      fail($sformatf("%s: TRIG_MERGED %0d and TRIG_DROPPED %0d, expected %0d and %0d", label,
                     merged[15:0], dropped[15:0], merged_expect, dropped_expect));
    end
    if (merged[15:0] != 16'hFFFF && inserts + merged_step + dropped_step != total) begin
      fail($sformatf("%s: %0d entries, %0d merged and %0d dropped for %0d expiries", label,
                     inserts, merged_step, dropped_step, total));
    end
  endtask

  // One no-drop case: an empty queue and a timer per partition, so each
  // partition gets exactly one entry and every later expiry merges
  task automatic merge_case(string label, int parts[$], int periods[$], int hold);
    bit [15:0] merged_before;
    bit [15:0] dropped_before;
    int        inserts;
    int        total;
    merged_before  = model.merged;
    dropped_before = model.dropped;
    inserts        = all_inserts();
    run_timers(parts, periods, hold, total);
    inserts = all_inserts() - inserts;
    if (inserts != parts.size()) begin
      fail($sformatf("%s: %0d trigger entries, expected %0d", label, inserts, parts.size()));
    end
    check_trigger_counts(label, total, inserts, model.count_add(merged_before, total - parts.size()),
                         dropped_before);
    drain_queue();
    idle(3);
  endtask

  task automatic test_merge_many();
    bit [31:0] d;
    bit [15:0] merged_before;
    bit [15:0] dropped_before;
    int        inserts;
    int        total;
    int        merging;
    int        dropping;
    int        hold;
    int        parts[$];
    int        periods[$];
    do_reset();
    idle(2);
    inflight_tb = '0;
    triggers_on = 1;
    foreach (trigger_inserts[p]) trigger_inserts[p] = 0;
    apb_read(TRIG_MERGED, d, 0);
    merged_seen = int'(d);
    apb_read(TRIG_DROPPED, d, 0);
    dropped_seen = int'(d);

    // Templates of one kind per partition
    for (int p = 0; p < NUM_PART; p++) begin
      apb_write(TEMPLATE_ADR + 4 * p, 32'h5000_0000 + 32'(p) * 64, 4'hF, 0);
      apb_write(TEMPLATE_CMD + 4 * p, push_word(0, p % 4, 4 + p % 13, int'(p % 5 == 4), p % 2),
                4'hF, 0);
    end

    // Several timers at PERIOD 1 and 2
    merge_case("four at PERIOD 1", '{2, 9, 14, 21}, '{1, 1, 1, 1}, 60);
    merge_case("three at PERIOD 1", '{4, 5, 6}, '{1, 1, 1}, 60);
    merge_case("four at PERIOD 2", '{0, 7, 15, 23}, '{2, 2, 2, 2}, 60);
    merge_case("six at PERIOD 1 to 3", '{1, 3, 10, 11, 19, 22}, '{1, 2, 3, 1, 2, 3}, 90);

    // A full queue holds entries for partitions 3 and 8, but none for 17. The
    // trigger of 17 is served within three cycles, before its next expiry, so
    // each of its expiries is dropped once and every other expiry merges.
    merged_before  = model.merged;
    dropped_before = model.dropped;
    apb_write(CMD_PUSH, push_word(3, 0, 8, int'(model.value[TEMPLATE_CMD + 4 * 3][12]),
                                  int'(model.value[TEMPLATE_CMD + 4 * 3][13])), 4'hF, 0);
    apb_write(CMD_PUSH, push_word(8, 1, 9, int'(model.value[TEMPLATE_CMD + 4 * 8][12]),
                                  int'(model.value[TEMPLATE_CMD + 4 * 8][13])), 4'hF, 0);
    for (int p = 0; p < NUM_PART && model.q_count() < QUEUE_DEPTH; p++) begin
      if (p != 3 && p != 8 && p != 17) apb_write(CMD_PUSH, push_word(p, 0, 8), 4'hF, 0);
    end
    apb_read(QUEUE_STATUS, d, 0);
    if (d[8] !== 1'b1) fail("queue not full before the drop case");
    inserts = all_inserts();
    begin
      longint written[3];
      int     drop_parts[3] = '{3, 8, 17};
      int     drop_periods[3] = '{1, 1, 7};
      foreach (drop_parts[k]) begin
        apb_write(PERIOD + 4 * drop_parts[k], 32'(drop_periods[k]), 4'hF, 0);
        written[k] = last_exec_cycle;
      end
      idle(80);
      merging  = 0;
      dropping = 0;
      foreach (drop_parts[k]) begin
        apb_write(PERIOD + 4 * drop_parts[k], 32'd0, 4'hF, 0);
        if (k < 2) merging += expiries(written[k], last_exec_cycle, drop_periods[k]);
        else dropping = expiries(written[k], last_exec_cycle, drop_periods[k]);
      end
      idle(30);
    end
    inserts = all_inserts() - inserts;
    if (inserts != 0) fail($sformatf("%0d trigger entries in a full queue", inserts));
    check_trigger_counts("full queue", merging + dropping, inserts,
                         model.count_add(merged_before, merging),
                         model.count_add(dropped_before, dropping));
    model.value[IRQ_STATUS][7] = 1'b1;
    apb_read(IRQ_STATUS, d, 0);
    if (d[7] !== 1'b1) fail("TRIGGER_DROPPED status after the drop case");
    apb_write(IRQ_STATUS, 32'h3FF);
    model.value[IRQ_STATUS] = '0;
    drain_queue();
    idle(3);

    // Sixteen timers at PERIOD 1 fill the queue and stay below 0xFFFF
    for (int p = 0; p < QUEUE_DEPTH; p++) begin
      parts.push_back(p);
      periods.push_back(1);
    end
    hold = (16'hFFFF - int'(model.merged)) / QUEUE_DEPTH - 120;
    if (hold < 100) fail("no room below 0xFFFF for the saturation case");
    merged_before  = model.merged;
    dropped_before = model.dropped;
    inserts        = all_inserts();
    run_timers(parts, periods, hold, total);
    inserts = all_inserts() - inserts;
    if (inserts != QUEUE_DEPTH) fail($sformatf("%0d trigger entries, expected 16", inserts));
    if (int'(merged_before) + total - inserts >= 'hFFFF) fail("saturation case hit 0xFFFF early");
    check_trigger_counts("sixteen below 0xFFFF", total, inserts,
                         model.count_add(merged_before, total - inserts), dropped_before);

    // The other eight timers have no entry beside the full queue, so only
    // pending merges cross 0xFFFF. They stop more than eight cycles apart, so
    // one trigger is served and dropped in every cycle from the first expiry
    // to the last stop.
    merged_before  = model.merged;
    dropped_before = model.dropped;
    inserts        = all_inserts();
    begin
      longint written[NUM_PART];
      longint first_expiry;
      total = 0;
      for (int p = QUEUE_DEPTH; p < NUM_PART; p++) begin
        apb_write(PERIOD + 4 * p, 32'd1, 4'hF, 0);
        written[p] = last_exec_cycle;
      end
      first_expiry = written[QUEUE_DEPTH] + 2;
      idle(300);
      for (int p = QUEUE_DEPTH; p < NUM_PART; p++) begin
        apb_write(PERIOD + 4 * p, 32'd0, 4'hF, 0);
        total += expiries(written[p], last_exec_cycle, 1);
        idle(12);
      end
      dropping = int'(last_exec_cycle - first_expiry);
      idle(20);
    end
    inserts = all_inserts() - inserts;
    if (inserts != 0) fail($sformatf("%0d trigger entries in a full queue", inserts));
    check_trigger_counts("eight crossing 0xFFFF", total, inserts,
                         model.count_add(merged_before, total - dropping),
                         model.count_add(dropped_before, dropping));
    if (model.merged != 16'hFFFF) fail("saturation case did not reach 0xFFFF");
    apb_write(IRQ_STATUS, 32'h3FF);

    // Sixteen merges a cycle, one of them into the queue, hold 0xFFFF
    merged_before  = model.merged;
    dropped_before = model.dropped;
    inserts        = all_inserts();
    run_timers(parts, periods, 100, total);
    inserts = all_inserts() - inserts;
    if (inserts != 0) fail($sformatf("%0d trigger entries beside queued commands", inserts));
    check_trigger_counts("sixteen at 0xFFFF", total, inserts, model.count_add(merged_before, total),
                         dropped_before);

    drain_queue();
    idle(3);
    triggers_on = 0;
  endtask

  // Eight factor entries, launch n / 4 and mode n mod 4
  task automatic test_factors();
    bit [31:0]         d;
    bit [FACTOR_W-1:0] written [NUM_LAUNCH * NUM_MODES];
    do_reset();
    idle(2);
    for (int n = 0; n < NUM_LAUNCH * NUM_MODES; n++) begin
      apb_read(MODE_FACTOR + 4 * n, d, 0);
      if (d !== 32'(8 >> (n % 4))) fail($sformatf("MODE_FACTOR %0d reset %08h", n, d));
      apb_read(MODE_FACTOR + FORCE_VIEW + 4 * n, d, 0);
      if (d !== 32'(8 >> (n % 4))) fail($sformatf("MODE_FACTOR_IF %0d reset %08h", n, d));
      if (tables.factor[n / 4][n % 4] !== FACTOR_W'(8 >> (n % 4))) begin
        fail($sformatf("factor in force [%0d][%0d] at reset", n / 4, n % 4));
      end
    end

    // Shadow writes reach the shadow only
    for (int n = 0; n < NUM_LAUNCH * NUM_MODES; n++) begin
      written[n] = FACTOR_W'(15 - n);
      apb_write(MODE_FACTOR + 4 * n, 32'hFFFF_FFF0 | 32'(written[n]), 4'hF, 0);
    end
    apb_write(MODE_FACTOR + 4 * 6, 32'h0000_0003, 4'h2, 0);
    for (int n = 0; n < NUM_LAUNCH * NUM_MODES; n++) begin
      apb_read(MODE_FACTOR + 4 * n, d, 0);
      if (d !== 32'(written[n])) fail($sformatf("MODE_FACTOR %0d %08h", n, d));
      if (shadow.factor[n / 4][n % 4] !== written[n]) begin
        fail($sformatf("shadow factor [%0d][%0d]", n / 4, n % 4));
      end
      if (tables.factor[n / 4][n % 4] !== FACTOR_W'(8 >> (n % 4))) begin
        fail($sformatf("factor [%0d][%0d] in force before the commit", n / 4, n % 4));
      end
    end
    apb_write(MODE_FACTOR + FORCE_VIEW + 4 * 5, 32'd1, 4'hF, 1);
    apb_read(CGROUP, d, 0);
    apb_read(MODE_FACTOR + FORCE_VIEW + 4 * 8, d, 1);

    // Commit
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    idle(2);
    @(negedge clk);
    commit_apply = 1'b1;
    @(negedge clk);
    commit_apply = 1'b0;
    for (int n = 0; n < NUM_LAUNCH * NUM_MODES; n++) begin
      if (tables.factor[n / 4][n % 4] !== written[n]) begin
        fail($sformatf("factor [%0d][%0d] in force after the commit", n / 4, n % 4));
      end
      apb_read(MODE_FACTOR + FORCE_VIEW + 4 * n, d, 0);
      if (d !== 32'(written[n])) fail($sformatf("MODE_FACTOR_IF %0d %08h", n, d));
    end

    // A LOS entry written in the apply cycle goes with the next commit
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    fork
      apb_write(MODE_FACTOR + 4 * 7, 32'd12, 4'hF, 0);
      begin
        wait_exec_cycle();
        commit_apply = 1'b1;
        @(negedge clk);
        commit_apply = 1'b0;
      end
    join
    if (tables.factor[LAUNCH_LOS][3] !== written[7] || shadow.factor[LAUNCH_LOS][3] !== 4'd12) begin
      fail("same-cycle LOS factor write");
    end
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    @(negedge clk);
    commit_apply = 1'b1;
    @(negedge clk);
    commit_apply = 1'b0;
    if (tables.factor[LAUNCH_LOS][3] !== 4'd12) fail("LOS factor after the second commit");
    idle(2);
  endtask

  task automatic test_commit();
    bit [31:0]         d;
    logic [BASE_W-1:0] in_force;
    apb_write(BASE_COST + 4 * 7, 32'd300, 4'hF, 0);
    apb_write(LEVEL_BUDGET + 4 * 2, 32'd500, 4'hF, 0);
    apb_write(MODE_FACTOR + 4 * 1, 32'd5, 4'hF, 0);
    if (tables.base[7] !== 10'd64) fail("shadow write reached tables in force");
    apb_read(BASE_COST + FORCE_VIEW + 4 * 7, d, 0);
    if (d !== 32'd64) fail("in-force view");
    apb_write(BASE_COST + FORCE_VIEW + 4 * 7, 32'd1, 4'hF, 1);
    apb_write(COMMIT, 32'd0, 4'hF, 0);
    if (commit_pending !== 1'b0) fail("COMMIT 0 raised pending");
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    apb_read(STATUS, d, 0);
    if (d[0] !== 1'b1 || commit_pending !== 1'b1) fail("commit pending");
    idle(5);
    @(negedge clk);
    commit_apply = 1'b1;
    @(negedge clk);
    commit_apply = 1'b0;
    if (tables.base[7] !== 10'd300 || tables.level_budget[2] !== 10'd500
        || tables.factor[LAUNCH_LOC][1] !== 4'd5) begin
      fail("commit did not apply");
    end
    if (commit_pending !== 1'b0) fail("pending after apply");

    // Shadow write in the apply cycle goes with the next commit
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    fork
      apb_write(BASE_COST + 4 * 7, 32'd400, 4'hF, 0);
      begin
        wait_exec_cycle();
        commit_apply = 1'b1;
        @(negedge clk);
        commit_apply = 1'b0;
      end
    join
    if (tables.base[7] !== 10'd300 || shadow.base[7] !== 10'd400) fail("same-cycle shadow write");

    // Memory base costs take the same shadow and commit
    in_force = tables.mbase[7];
    apb_write(MEM_BASE + 4 * 7, 32'd0, 4'hF, 0);
    apb_write(MEM_BASE + 4 * 7, 32'd5, 4'h1, 0);
    apb_write(MEM_BASE + 4 * 23, 32'hFFFF_FFFF, 4'hF, 0);
    apb_write(MEM_BASE + 4 * 0, 32'd0, 4'hF, 0);
    apb_write(MEM_BASE + 4 * 0, 32'h0000_0355, 4'h2, 0);
    if (tables.mbase[7] !== in_force || shadow.mbase[7] !== 10'd5 || shadow.mbase[23] !== 10'd1023
        || shadow.mbase[0] !== 10'h300) begin
      fail("memory base shadow writes");
    end
    apb_read(MEM_BASE + FORCE_VIEW + 4 * 7, d, 0);
    if (d !== 32'(in_force)) fail("memory base in-force view before the commit");
    apb_read(MEM_BASE + 4 * 23, d, 0);
    if (d !== 32'd1023) fail("memory base shadow readback");
    apb_write(MEM_BASE + FORCE_VIEW + 4 * 7, 32'd1, 4'hF, 1);
    apb_read(MEM_BASE + 4 * NUM_PART, d, 1);
    apb_read(MEM_BASE - 4, d, 1);
    apb_read(MEM_BASE + FORCE_VIEW + 4 * NUM_PART, d, 1);
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    idle(3);
    @(negedge clk);
    commit_apply = 1'b1;
    @(negedge clk);
    commit_apply = 1'b0;
    if (tables.mbase[7] !== 10'd5 || tables.mbase[23] !== 10'd1023 || tables.mbase[0] !== 10'h300
        || tables.base[7] !== 10'd400) begin
      fail("commit did not apply the memory base costs");
    end
    apb_read(MEM_BASE + FORCE_VIEW + 4 * 23, d, 0);
    if (d !== 32'd1023) fail("memory base in-force view after the commit");

    // A memory base write in the apply cycle goes with the next commit
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    fork
      apb_write(MEM_BASE + 4 * 7, 32'd400, 4'hF, 0);
      begin
        wait_exec_cycle();
        commit_apply = 1'b1;
        @(negedge clk);
        commit_apply = 1'b0;
      end
    join
    if (tables.mbase[7] !== 10'd5 || shadow.mbase[7] !== 10'd400) begin
      fail("same-cycle memory base shadow write");
    end

    // COMMIT written in the apply cycle stays pending
    apb_write(COMMIT, 32'd1, 4'hF, 0);
    fork
      apb_write(COMMIT, 32'd1, 4'hF, 0);
      begin
        wait_exec_cycle();
        commit_apply = 1'b1;
        @(negedge clk);
        commit_apply = 1'b0;
      end
    join
    if (commit_pending !== 1'b1 || tables.base[7] !== 10'd400) fail("same-cycle COMMIT");
    @(negedge clk);
    commit_apply = 1'b1;
    @(negedge clk);
    commit_apply = 1'b0;
    idle(2);
  endtask

  task automatic tap_access(bit write, int addr, bit [31:0] wdata);
    @(negedge clk);
    tap_req   = 1'b1;
    tap_write = write;
    tap_addr  = APB_ADDR_W'(addr);
    tap_wdata = wdata;
    @(negedge clk);
    tap_req   = 1'b0;
    tap_wdata = $urandom();
    tap_addr  = APB_ADDR_W'($urandom());
    while (tap_done !== 1'b1) @(negedge clk);
  endtask

  task automatic test_lock();
    bit [31:0] d;
    apb_write(IRQ_ENABLE, 32'h0F, 4'hF, 0);
    @(negedge clk);
    tap_lock = 1'b1;
    apb_write(IRQ_ENABLE, 32'hF0, 4'hF, 1);
    apb_read(IRQ_ENABLE, d, 1);
    if (d !== 0) fail("locked read data");
    apb_write(CMD_PUSH, push_word(1, 0, 8), 4'hF, 1);
    apb_read(IRQ_STATUS, d, 1);
    tap_access(0, IRQ_ENABLE, 0);
    if (tap_rdata !== 32'h0F) fail("TAP read under lock");
    tap_access(1, IRQ_ENABLE, 32'h3C);
    tap_access(0, IRQ_ENABLE, 0);
    if (tap_rdata !== 32'h3C) fail("TAP write under lock");
    tap_access(0, 12'hFFC, 0);
    tap_access(1, ID, 32'h1);
    @(negedge clk);
    tap_lock = 1'b0;
    apb_read(IRQ_ENABLE, d, 0);
    if (d !== 32'h3C) fail("TAP write not seen over APB");
    apb_read(IRQ_STATUS, d, 0);
    if (d[6] !== 1'b0) fail("locked push refused set a status bit");

    // TAP requests racing APB transfers
    repeat (200) begin
      fork
        apb($urandom_range(0, 1), $urandom_range(0, 15) * 4, $urandom(), 4'($urandom()));
        begin
          idle($urandom_range(0, 3));
          tap_access($urandom_range(0, 1), $urandom_range(0, 15) * 4, $urandom());
        end
      join
    end
  endtask

  task automatic random_traffic(int n);
    int addrs[$];
    foreach (model.acc[a]) addrs.push_back(a);
    repeat (n) begin
      int  a = addrs[$urandom_range(0, addrs.size() - 1)];
      bit  w = $urandom_range(0, 1);
      bit [31:0] v = $urandom();
      if (a == ID || a == VERSION) a = $urandom_range(0, 4095);
      if (a >= TEMPLATE_CMD && a < TEMPLATE_CMD + 4 * NUM_PART) v[20:16] = 5'($urandom_range(3, 17));
      if (a == CMD_PUSH) begin
        v = push_word($urandom_range(0, 25), $urandom_range(0, 3), $urandom_range(3, 17),
                      $urandom_range(0, 1), $urandom_range(0, 1));
      end
      if (a >= PERIOD && a < PERIOD + 4 * NUM_PART) v = 0;
      apb(w, a, v, 4'($urandom()));
    end
  endtask

  task automatic test_reset();
    bit [31:0] d;
    repeat (20) begin
      fork
        begin : traffic
          forever random_traffic(1);
        end
        begin
          idle($urandom_range(2, 60));
          #($urandom_range(1, 30) * 0.1);
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      #0.5;
      if (pready !== 1'b0) fail("pready in reset");
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      events  = '0;
      unverified = '0;
      q_remove = 1'b0;
      idle($urandom_range(1, 4));

      // Setup phase in the first cycle after release
      @(negedge clk);
      rst_n   = 1'b1;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = APB_ADDR_W'(IRQ_ENABLE);
      @(negedge clk);
      penable = 1'b1;
      do @(posedge clk); while (pready !== 1'b1);
      if (prdata !== 0 || pslverr !== 0) fail("first access after reset");
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      apb_read(FAULT_ENABLE, d, 0);
      if (d !== 32'hF) fail("FAULT_ENABLE after reset");
      apb_read(QUEUE_STATUS, d, 0);
      if (d[9] !== 1'b1) fail("queue not empty after reset");
    end
    test_reset_values();
  endtask

  task automatic test_random();
    repeat (1500) begin
      fork
        random_traffic(1);
        begin
          @(negedge clk);
          events = ($urandom_range(0, 3) == 0) ? lhs_events_t'(11'($urandom())) : '0;
          unverified = ($urandom_range(0, 7) == 0) ? NUM_PART'($urandom() & $urandom()) : '0;
          part_status[$urandom_range(0, NUM_PART - 1)] = lhs_part_status_t'(20'($urandom()));
          part_tokens[$urandom_range(0, NUM_PART - 1)] = COST_W'($urandom());
          pwr_status = lhs_pwr_status_t'(44'({$urandom(), $urandom()}));
          ring_head  = 16'($urandom());
          inflight_tb = '0;
          for (int i = 0; i < QUEUE_DEPTH; i++) begin
            if (q_valid[i] && $urandom_range(0, 3) == 0) inflight_tb[i] = 1'b1;
          end
          q_remove = 1'b0;
          if ($urandom_range(0, 3) == 0) begin
            int k = $urandom_range(0, QUEUE_DEPTH - 1);
            if (q_valid[k]) begin
              q_remove     = 1'b1;
              q_remove_idx = 4'(k);
            end
          end
          commit_apply = commit_pending && ($urandom_range(0, 5) == 0);
          if ($urandom_range(0, 11) == 0) tap_lock = !tap_lock;
          @(negedge clk);
          events       = '0;
          unverified   = '0;
          q_remove     = 1'b0;
          commit_apply = 1'b0;
        end
        begin
          if ($urandom_range(0, 7) == 0) tap_access($urandom_range(0, 1), $urandom_range(0, 80) * 4,
                                                    $urandom());
        end
      join
    end
    @(negedge clk);
    tap_lock = 1'b0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "all";
    $display("tb_lhs_regs: test %s", name);
    do_reset();
    idle(2);
    if (name == "reset_values" || name == "all") test_reset_values();
    if (name == "access" || name == "all") test_access();
    if (name == "w1c" || name == "all") test_w1c();
    if (name == "queue" || name == "all") test_queue();
    if (name == "periodic" || name == "all") test_periodic();
    if (name == "kind" || name == "all") test_kind();
    if (name == "launch" || name == "all") test_launch();
    if (name == "merge_many" || name == "all") test_merge_many();
    if (name == "commit" || name == "all") test_commit();
    if (name == "factors" || name == "all") test_factors();
    if (name == "lock" || name == "all") test_lock();
    if (name == "unverified" || name == "all") test_unverified();
    if (name == "reset" || name == "all") test_reset();
    if (name == "random" || name == "all") test_random();
    idle(5);
    if (checks < 20) fail($sformatf("only %0d cycles checked", checks));
    if (errors == 0) begin
      $display("%0d cycles checked", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "FATAL timeout");
  end

endmodule

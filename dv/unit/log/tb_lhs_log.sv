// =============================================================================
// tb_lhs_log.sv
// Unit testbench for the record ring writer and RAS reports
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_log;

  import lhs_pkg::*;
  import lhs_dma_pkg::*;
  import axi_mem_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam longint WATCHDOG = 300000;

  string       test_name = "basic";
  int unsigned seed      = 1;
  int unsigned errors    = 0;
  int unsigned checks    = 0;
  rand_src     rng;

  int unsigned records_total;
  int unsigned pass_pct;
  int unsigned ras_ready_pct;
  int unsigned sw_pct;
  int unsigned sw_pause_pct;
  int unsigned rec_pct;
  int unsigned mem_pct;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic   clk   = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1.667 clk = !clk;

  // Reset is asserted at time zero, ahead of the rising edge that a simulator
  // may give every clock at time zero
  initial rst_n = 1'b0;

  logic [AXI_ID_W-1:0]        awid;
  logic [AXI_ADDR_W-1:0]      awaddr;
  logic [7:0]                 awlen;
  logic [2:0]                 awsize;
  logic [1:0]                 awburst;
  logic [3:0]                 awcache;
  logic [2:0]                 awprot;
  logic                       awvalid;
  logic                       awready;
  logic [AXI_DATA_W-1:0]      wdata;
  logic [AXI_STRB_W-1:0]      wstrb;
  logic                       wlast;
  logic                       wvalid;
  logic                       wready;
  logic [AXI_ID_W-1:0]        bid;
  logic [1:0]                 bresp;
  logic                       bvalid;
  logic                       bready;
  logic [AXI_ID_W-1:0]        arid;
  logic [AXI_ADDR_W-1:0]      araddr;
  logic [7:0]                 arlen;
  logic [2:0]                 arsize;
  logic [1:0]                 arburst;
  logic [3:0]                 arcache;
  logic [2:0]                 arprot;
  logic                       arvalid;
  logic                       arready;
  logic [AXI_ID_W-1:0]        rid;
  logic [AXI_DATA_W-1:0]      rdata;
  logic [1:0]                 rresp;
  logic                       rlast;
  logic                       rvalid;
  logic                       rready;

  logic                       rec_valid = 1'b0;
  lhs_record_t                rec = '0;
  logic                       rec_memory = 1'b0;
  logic                       rec_ready;
  logic                       wr_req_valid;
  logic [AXI_ADDR_W-1:0]      wr_req_addr;
  logic [RECORD_BEATS*64-1:0] wr_req_data;
  logic                       wr_req_ready;
  logic                       wr_resp_valid;
  logic                       wr_resp_err;
  lhs_cfg_t                   cfg = '0;
  logic [15:0]                ring_head;
  logic                       ras_valid;
  logic                       ras_ready = 1'b0;
  lhs_ras_t                   ras_data;
  logic                       record_written;
  logic                       session_done;
  logic                       session_fail;
  logic                       record_lost;

  logic                       desc_req_ready;
  logic                       desc_valid;
  logic [PART_W-1:0]          desc_part;
  logic [63:0]                desc_word;
  logic [DESC_IDX_W-1:0]      desc_index;
  logic                       desc_err;
  logic                       data_valid;
  logic [PART_W-1:0]          data_part;
  lhs_msg_t                   data_msg;
  logic [NUM_PART-1:0]        mask_done;
  logic                       read_err;
  logic [PART_W-1:0]          read_err_part;
  logic [NUM_PART-1:0]        reads_idle;

  lhs_log u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .rec_valid_i     (rec_valid),
    .rec_i           (rec),
    .rec_memory_i    (rec_memory),
    .rec_ready_o     (rec_ready),
    .wr_req_valid_o  (wr_req_valid),
    .wr_req_addr_o   (wr_req_addr),
    .wr_req_data_o   (wr_req_data),
    .wr_req_ready_i  (wr_req_ready),
    .wr_resp_valid_i (wr_resp_valid),
    .wr_resp_err_i   (wr_resp_err),
    .cfg_i           (cfg),
    .ring_head_o     (ring_head),
    .ras_valid_o     (ras_valid),
    .ras_ready_i     (ras_ready),
    .ras_data_o      (ras_data),
    .record_written_o(record_written),
    .session_done_o  (session_done),
    .session_fail_o  (session_fail),
    .record_lost_o   (record_lost)
  );

  // The AXI manager carries the record writes; its read side stays idle
  lhs_dma u_dma (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .axi_awid_o          (awid),
    .axi_awaddr_o        (awaddr),
    .axi_awlen_o         (awlen),
    .axi_awsize_o        (awsize),
    .axi_awburst_o       (awburst),
    .axi_awcache_o       (awcache),
    .axi_awprot_o        (awprot),
    .axi_awvalid_o       (awvalid),
    .axi_awready_i       (awready),
    .axi_wdata_o         (wdata),
    .axi_wstrb_o         (wstrb),
    .axi_wlast_o         (wlast),
    .axi_wvalid_o        (wvalid),
    .axi_wready_i        (wready),
    .axi_bid_i           (bid),
    .axi_bresp_i         (bresp),
    .axi_bvalid_i        (bvalid),
    .axi_bready_o        (bready),
    .axi_arid_o          (arid),
    .axi_araddr_o        (araddr),
    .axi_arlen_o         (arlen),
    .axi_arsize_o        (arsize),
    .axi_arburst_o       (arburst),
    .axi_arcache_o       (arcache),
    .axi_arprot_o        (arprot),
    .axi_arvalid_o       (arvalid),
    .axi_arready_i       (arready),
    .axi_rid_i           (rid),
    .axi_rdata_i         (rdata),
    .axi_rresp_i         (rresp),
    .axi_rlast_i         (rlast),
    .axi_rvalid_i        (rvalid),
    .axi_rready_o        (rready),
    .desc_req_i          (1'b0),
    .desc_req_part_i     ('0),
    .desc_req_addr_i     ('0),
    .desc_req_len_i      ('0),
    .desc_req_first_i    ('0),
    .desc_req_hold_i     (1'b0),
    .desc_req_ready_o    (desc_req_ready),
    .desc_valid_o        (desc_valid),
    .desc_part_o         (desc_part),
    .desc_word_o         (desc_word),
    .desc_index_o        (desc_index),
    .desc_err_o          (desc_err),
    .desc_room_i         ('0),
    .stream_start_i      (1'b0),
    .stream_part_i       ('0),
    .stream_tag_i        ('0),
    .stream_seed_addr_i  ('0),
    .stream_seed_words_i ('0),
    .stream_mask_addr_i  ('0),
    .stream_mask_beats_i ('0),
    .stream_exp_addr_i   ('0),
    .stream_exp_words_i  ('0),
    .stream_stop_i       (1'b0),
    .stream_stop_part_i  ('0),
    .data_valid_o        (data_valid),
    .data_part_o         (data_part),
    .data_msg_o          (data_msg),
    .data_room_i         ('0),
    .mask_done_o         (mask_done),
    .seed_credit_i       (1'b0),
    .exp_credit_i        (1'b0),
    .credit_part_i       ('0),
    .credit_count_i      ('0),
    .read_err_o          (read_err),
    .read_err_part_o     (read_err_part),
    .reads_idle_o        (reads_idle),
    .wr_req_valid_i      (wr_req_valid),
    .wr_req_addr_i       (wr_req_addr),
    .wr_req_data_i       (wr_req_data),
    .wr_req_ready_o      (wr_req_ready),
    .wr_resp_valid_o     (wr_resp_valid),
    .wr_resp_err_o       (wr_resp_err)
  );

  axi_mem #(
    .ID_W   (AXI_ID_W),
    .ADDR_W (AXI_ADDR_W)
  ) u_mem (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .awid_i    (awid),
    .awaddr_i  (awaddr),
    .awlen_i   (awlen),
    .awsize_i  (awsize),
    .awburst_i (awburst),
    .awvalid_i (awvalid),
    .awready_o (awready),
    .wdata_i   (wdata),
    .wstrb_i   (wstrb),
    .wlast_i   (wlast),
    .wvalid_i  (wvalid),
    .wready_o  (wready),
    .bid_o     (bid),
    .bresp_o   (bresp),
    .bvalid_o  (bvalid),
    .bready_i  (bready),
    .arid_i    (arid),
    .araddr_i  (araddr),
    .arlen_i   (arlen),
    .arsize_i  (arsize),
    .arburst_i (arburst),
    .arvalid_i (arvalid),
    .arready_o (arready),
    .rid_o     (rid),
    .rdata_o   (rdata),
    .rresp_o   (rresp),
    .rlast_o   (rlast),
    .rvalid_o  (rvalid),
    .rready_i  (rready)
  );

  function automatic void fail(input string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  // Outputs in reset are sampled once the edge has settled, so that a reset
  // asserted at the same edge, as at time zero, has acted
  always @(posedge clk) begin
    #0.01;
    if (!rst_n && (ras_valid || awvalid || wvalid || record_written || session_done || session_fail ||
                   record_lost)) begin
      fail("an output is active during reset");
    end
  end

  always @(posedge clk) begin
    if (rst_n && (arvalid || desc_valid || data_valid)) begin
      fail("read side active without requests");
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Severity of a session report, from the specification's table
  function automatic severity_e expected_severity(input status_e status);
    case (status)
      STATUS_FAIL:            return SEV_ERROR;
      STATUS_BAD_DESCRIPTOR:  return SEV_WARN;
      STATUS_AXI_ERROR:       return SEV_ERROR;
      STATUS_QUIESCE_TIMEOUT: return SEV_WARN;
      STATUS_SOFTWARE_ABORT:  return SEV_INFO;
      STATUS_ENGINE_RESET:    return SEV_ERROR;
      STATUS_CENTRAL_RESET:   return SEV_ERROR;
      STATUS_INVALID_STATE:   return SEV_FATAL;
      default:                return SEV_ERROR;
    endcase
  endfunction

  typedef struct {
    lhs_record_t rec;
    bit          memory;
    int unsigned slot;
    bit          lost;
  } ring_entry_t;

  // Records accepted by the DUT in order, the slot each must land in, and the
  // reports still expected
  ring_entry_t accepted[$];
  lhs_ras_t    ras_expected[$];
  int unsigned next_slot;
  int unsigned records_sent;
  int unsigned records_read;
  int unsigned records_lost;
  int unsigned fails_expected;
  int unsigned sessions_expected;
  int unsigned memory_sent;
  int unsigned launch_read[2];
  bit          clean_records;
  int unsigned written_seen;
  int unsigned done_seen;
  int unsigned fail_seen;
  int unsigned lost_seen;
  int unsigned ras_seen;
  int unsigned full_cycles;
  int unsigned ras_stall_cycles;
  int unsigned sw_paused;
  int unsigned error_slots[$];
  logic [15:0] ring_size;

  function automatic bit slot_is_bad(input int unsigned slot);
    foreach (error_slots[i]) begin
      if (error_slots[i] == slot) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] slot_addr(input int unsigned slot);
    return {cfg.ring_base[31:5], 5'd0} + 32'(slot * RECORD_BYTES);
  endfunction

  function automatic lhs_record_t random_record(input int unsigned serial);
    lhs_record_t r;
    r = {rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(),
         rng.next()};
    r.part     = PART_W'(rng.range(0, NUM_PART - 1));
    r.tag      = 4'(rng.next());
    r.status   = rng.chance(pass_pct) ? STATUS_PASS : status_e'(rng.range(1, 8));
    r.patterns = PATTERN_W'(serial);

    // A logic record as the session table lays it out: reserved fields 0,
    // LAUNCH in beat 0 bit 19
    if (clean_records) begin
      r.reserved0  = '0;
      r.reserved0b = '0;
      r.reserved0c = '0;
      r.reserved2  = '0;
      r.reserved2b = '0;
      r[19]        = rng.chance(50);
    end
    return r;
  endfunction

  // A memory record, or a memory session's record, as the session table
  // lays it out: KIND set in both. A memory record's bits 11:8 are reserved
  // and 0, which a session record would read as PASS.
  function automatic lhs_record_t random_memory_record(input int unsigned serial, input bit session);
    lhs_mem_record_t      m;
    lhs_mem_sess_record_t t;
    if (session) begin
      t = {rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(),
           rng.next()};
      t.part   = PART_W'(rng.range(0, NUM_PART - 1));
      t.kind   = KIND_MEMORY;
      t.tag    = 4'(rng.next());
      t.status = rng.chance(pass_pct) ? STATUS_PASS : status_e'(rng.range(1, 8));
      t.cycles = 32'(serial);
      return lhs_record_t'(t);
    end
    m = {rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(),
         rng.next()};
    m.reserved0c = '0;
    m.part       = PART_W'(rng.range(0, NUM_PART - 1));
    m.kind       = KIND_MEMORY;
    m.tag        = 4'(rng.next());
    m.fail_count = 16'(serial);
    return lhs_record_t'(m);
  endfunction

  function automatic void reset_model();
    accepted.delete();
    ras_expected.delete();
    next_slot = 0;
  endfunction

  // ===========================================================================
  // Record producer
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      // A memory record raises no report and no session event
      if (rec_valid && rec_ready) begin
        ring_entry_t e;
        lhs_ras_t    report;
        e.rec    = rec;
        e.memory = rec_memory;
        e.slot   = next_slot;
        e.lost   = slot_is_bad(next_slot);
        accepted.push_back(e);
        next_slot = (next_slot + 1 == ring_size) ? 0 : next_slot + 1;
        report            = '0;
        report.part       = rec.part;
        report.tag        = rec.tag;
        report.status     = rec.status;
        report.info       = 12'(e.slot);
        if (!rec_memory && (rec.status != STATUS_PASS)) begin
          report.severity   = expected_severity(rec.status);
          report.event_code = RAS_SESSION;
          ras_expected.push_back(report);
          fails_expected++;
        end
        if (!rec_memory && e.lost) begin
          report.severity   = SEV_ERROR;
          report.event_code = RAS_RECORD_LOST;
          ras_expected.push_back(report);
        end
        if (e.lost) begin
          records_lost++;
        end
        if (rec_memory) begin
          memory_sent++;
        end else begin
          sessions_expected++;
        end
        records_sent++;
        rec_valid <= 1'b0;
      end
      if (rec_valid && !rec_ready) begin
        full_cycles++;
      end
      if ((!rec_valid || rec_ready) && (records_sent + (rec_valid ? 1 : 0) < records_total) &&
          rng.chance(rec_pct)) begin
        rec_valid <= 1'b1;
        if ((mem_pct != 0) && rng.chance(mem_pct)) begin
          // Memory records, then now and then the session record behind them
          automatic bit session = rng.chance(25);
          rec        <= random_memory_record(records_sent + (rec_valid ? 1 : 0), session);
          rec_memory <= !session;
        end else begin
          rec        <= random_record(records_sent + (rec_valid ? 1 : 0));
          rec_memory <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Software: reads the ring at the tail and advances it
  // ===========================================================================

  int unsigned sw_wait;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sw_wait != 0) begin
        sw_wait--;
      end else if (rng.chance(sw_pause_pct)) begin
        sw_wait = rng.range(500, 3000);
        sw_paused++;
      end else if ((ring_head != cfg.ring_tail) && rng.chance(sw_pct)) begin
        ring_entry_t e;
        if (accepted.size() == 0) begin
          fail($sformatf("head %0d ahead of every accepted record", ring_head));
        end else begin
          e = accepted.pop_front();
          checks++;
          if (e.slot != int'(cfg.ring_tail)) begin
            fail($sformatf("record expected in slot %0d, tail is %0d", e.slot, cfg.ring_tail));
          end
          if (!e.lost) begin
            for (int b = 0; b < RECORD_BEATS; b++) begin
              logic [63:0] word;
              word = u_mem.read_word(longint'(slot_addr(e.slot)) + 8 * b);
              if (word != e.rec[64*b +: 64]) begin
                fail($sformatf("slot %0d beat %0d: %h, expected %h", e.slot, b, word, e.rec[64*b +: 64]));
              end
              if (b == 0 && !e.memory && word[19] == e.rec[19]) begin
                launch_read[e.rec[19]]++;
              end
            end
          end
          records_read++;
          cfg.ring_tail <= (cfg.ring_tail + 16'd1 == ring_size) ? 16'd0 : cfg.ring_tail + 16'd1;
        end
      end

      // The ring never holds more than size - 1 records
      if ((ring_size != 0) && (accepted.size() > int'(ring_size) - 1)) begin
        fail($sformatf("%0d records in a ring of %0d", accepted.size(), ring_size));
      end
    end
  end

  // ===========================================================================
  // RAS reports and events
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (ras_valid && ras_ready) begin
        ras_seen++;
        checks++;
        if (ras_expected.size() == 0) begin
          fail($sformatf("unexpected RAS report %h", ras_data));
        end else begin
          lhs_ras_t want;
          want = ras_expected.pop_front();
          if (ras_data != want) begin
            fail($sformatf("RAS report %h, expected %h", ras_data, want));
          end
        end
      end
      if (ras_valid && !ras_ready) begin
        ras_stall_cycles++;
      end
      written_seen += record_written ? 1 : 0;
      done_seen    += session_done ? 1 : 0;
      fail_seen    += session_fail ? 1 : 0;
      lost_seen    += record_lost ? 1 : 0;
      if ((record_lost || session_done) && !record_written) begin
        fail("record_lost or session_done without record_written");
      end
      if (session_fail && !session_done) begin
        fail("session_fail without session_done");
      end
      if (rng.chance(2)) begin
        ras_ready_pct = rng.chance(30) ? 0 : rng.range(5, 100);
      end
      ras_ready <= rng.chance(ras_ready_pct);
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic start_ring(input int unsigned size);
    ring_size      = 16'(size);
    cfg.ring_size  = 16'(size);
    cfg.ring_tail  = '0;
    cfg.ring_base  = 32'h2000_0000 + 32'(rng.range(0, 1000) * 32) + (rng.chance(30) ? 32'(rng.range(1, 31)) : 0);
    // Unused fields carry noise
    cfg.wait_bound = WAIT_BOUND_W'(rng.next());
    cfg.enable     = 1'b1;
  endtask

  function automatic bit drained();
    return (records_sent == records_total) && !rec_valid && (accepted.size() == 0) &&
           (ras_expected.size() == 0) && !ras_valid;
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    rng = new(seed);
    u_mem.set_seed(seed * 5 + 11);

    records_total = 300;
    pass_pct      = 60;
    ras_ready_pct = 70;
    sw_pct        = 40;
    sw_pause_pct  = 0;
    rec_pct       = 30;
    mem_pct       = 0;
    clean_records = 1'b0;
    launch_read   = '{0, 0};
    case (test_name)
      "basic": ;
      "full": begin
        records_total = 150;
        sw_pause_pct = 1;
        sw_pct       = 10;
        rec_pct      = 60;
      end
      "error": begin
        pass_pct = 30;
        rec_pct  = 60;
      end
      "reset": ;
      "launch": begin
        clean_records = 1'b1;
        pass_pct      = 50;
        rec_pct       = 60;
      end
      "memory": begin
        pass_pct = 40;
        rec_pct  = 60;
        mem_pct  = 70;
        sw_pct   = 20;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    start_ring(test_name == "full" ? rng.range(2, 5) : rng.range(2, 12));
    if ((test_name == "error") || (test_name == "memory")) begin
      error_slots.push_back(rng.range(0, ring_size - 1));
      error_slots.push_back(rng.range(0, ring_size - 1));
      foreach (error_slots[i]) begin
        u_mem.add_error(longint'(slot_addr(error_slots[i])) + 8 * rng.range(0, 3),
                        longint'(slot_addr(error_slots[i])) + 8 * 4, rng.chance(50) ? 2'b10 : 2'b11,
                        1'b0, 1'b1);
      end
    end
    reset_model();
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // A ring of one slot holds no record, so nothing may be taken
    if (test_name == "full") begin
      logic [15:0] size;
      size          = ring_size;
      cfg.ring_size = 16'd1;
      ring_size     = 16'd1;
      repeat (300) @(posedge clk);
      if (records_sent != 0) begin
        fail("a record was taken with a ring of one slot");
      end
      #0.5;
      cfg.ring_size = size;
      ring_size     = size;
    end

    if (test_name == "reset") begin
      for (int r = 0; r < 3; r++) begin
        repeat (rng.range(500, 3000)) @(posedge clk);
        #0.5;
        rst_n     = 1'b0;
        rec_valid = 1'b0;
        cfg       = '0;
        ring_size = '0;
        repeat (rng.range(1, 5)) @(posedge clk);
        #0.5;
        reset_model();
        records_sent  = 0;
        records_total = 300;

        // A record offered in the first cycle after the reset waits for
        // software to set the ring up again, then lands in slot 0
        rec_valid = 1'b1;
        rec       = random_record(0);
        rst_n     = 1'b1;
        repeat (rng.range(1, 20)) @(posedge clk);
        #0.5;
        if (records_sent != 0) begin
          fail("a record was taken before the ring was set up");
        end
        if (ring_head != 16'd0) begin
          fail($sformatf("head %0d after reset", ring_head));
        end
        start_ring(rng.range(2, 12));
        repeat (2) @(posedge clk);
        #0.5;
        if (records_sent != 1) begin
          fail("the held record was not taken once the ring was set up");
        end
      end
    end

    while (!drained() && (cycle < WATCHDOG)) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);

    if (cycle >= WATCHDOG) begin
      fail($sformatf("watchdog: %0d sent, %0d read, %0d reports left", records_sent, records_read,
                     ras_expected.size()));
    end
    if (u_mem.protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    end
    if (test_name != "reset") begin
      if ((written_seen != records_total) || (done_seen != sessions_expected) ||
          (fail_seen != fails_expected) || (lost_seen != records_lost)) begin
        fail($sformatf("events: written %0d/%0d done %0d/%0d fail %0d/%0d lost %0d/%0d", written_seen,
                       records_total, done_seen, sessions_expected, fail_seen, fails_expected,
                       lost_seen, records_lost));
      end
      if (int'(ring_head) != int'(cfg.ring_tail)) begin
        fail($sformatf("head %0d, tail %0d after draining", ring_head, cfg.ring_tail));
      end
    end
    if ((test_name == "full") && ((full_cycles < 1000) || (sw_paused == 0))) begin
      fail($sformatf("ring was never held full (%0d cycles)", full_cycles));
    end
    if (((test_name == "error") || (test_name == "memory")) && (records_lost == 0)) begin
      fail("no record was lost");
    end
    if ((test_name == "memory") && ((memory_sent < 50) || (sessions_expected < 50))) begin
      fail($sformatf("%0d memory records and %0d session records", memory_sent, sessions_expected));
    end
    if ((test_name == "launch") && ((launch_read[0] < 20) || (launch_read[1] < 20))) begin
      fail($sformatf("%0d LOC and %0d LOS records read back", launch_read[0], launch_read[1]));
    end
    if (ras_stall_cycles < 100) begin
      fail("RAS back-pressure never held a report");
    end

    $display("%s: ring %0d, %0d records (%0d memory), %0d lost, %0d reports, %0d held cycles, %0d RAS stall cycles",
             test_name, ring_size, records_read, memory_sent, records_lost, ras_seen, full_cycles,
             ras_stall_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

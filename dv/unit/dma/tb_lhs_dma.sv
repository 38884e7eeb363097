// =============================================================================
// tb_lhs_dma.sv
// Unit testbench for the AXI4 manager
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_dma;

  import lhs_pkg::*;
  import lhs_dma_pkg::*;
  import axi_mem_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned SEED_LIMIT = 512;
  localparam int unsigned EXP_LIMIT  = 32;
  localparam longint      WATCHDOG   = 400000;

  string       test_name = "basic";
  int unsigned seed      = 1;
  int unsigned sessions  = 2;
  int unsigned errors    = 0;
  int unsigned checks    = 0;
  rand_src     rng;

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

  logic                       desc_req = 1'b0;
  logic [PART_W-1:0]          desc_req_part = '0;
  logic [AXI_ADDR_W-1:0]      desc_req_addr = '0;
  logic [DESC_IDX_W-1:0]      desc_req_len = DESC_IDX_W'(DESC_WORDS);
  logic [DESC_IDX_W-1:0]      desc_req_first = '0;
  logic                       desc_req_hold = 1'b0;
  logic                       desc_req_ready;
  logic                       desc_valid;
  logic [PART_W-1:0]          desc_part;
  logic [63:0]                desc_word;
  logic [DESC_IDX_W-1:0]      desc_index;
  logic                       desc_err;
  logic [NUM_PART-1:0]        desc_room = '0;

  logic                       stream_start = 1'b0;
  logic [PART_W-1:0]          stream_part = '0;
  logic [TAG_W-1:0]           stream_tag = '0;
  logic [AXI_ADDR_W-1:0]      stream_seed_addr = '0;
  logic [WORDS_W-1:0]         stream_seed_words = '0;
  logic [AXI_ADDR_W-1:0]      stream_mask_addr = '0;
  logic [MASK_BEATS_W-1:0]    stream_mask_beats = '0;
  logic [AXI_ADDR_W-1:0]      stream_exp_addr = '0;
  logic [WORDS_W-1:0]         stream_exp_words = '0;
  logic                       stream_stop = 1'b0;
  logic [PART_W-1:0]          stream_stop_part = '0;

  logic                       data_valid;
  logic [PART_W-1:0]          data_part;
  lhs_msg_t                   data_msg;
  logic [NUM_PART-1:0]        data_room = '0;
  logic [NUM_PART-1:0]        mask_done;

  logic                       seed_credit = 1'b0;
  logic                       exp_credit = 1'b0;
  logic [PART_W-1:0]          credit_part = '0;
  logic [15:0]                credit_count = '0;

  logic                       read_err;
  logic [PART_W-1:0]          read_err_part;
  logic [NUM_PART-1:0]        reads_idle;

  logic                       wr_req_valid = 1'b0;
  logic [AXI_ADDR_W-1:0]      wr_req_addr = '0;
  logic [RECORD_BEATS*64-1:0] wr_req_data = '0;
  logic                       wr_req_ready;
  logic                       wr_resp_valid;
  logic                       wr_resp_err;

  lhs_dma u_dut (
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
    .desc_req_i          (desc_req),
    .desc_req_part_i     (desc_req_part),
    .desc_req_addr_i     (desc_req_addr),
    .desc_req_len_i      (desc_req_len),
    .desc_req_first_i    (desc_req_first),
    .desc_req_hold_i     (desc_req_hold),
    .desc_req_ready_o    (desc_req_ready),
    .desc_valid_o        (desc_valid),
    .desc_part_o         (desc_part),
    .desc_word_o         (desc_word),
    .desc_index_o        (desc_index),
    .desc_err_o          (desc_err),
    .desc_room_i         (desc_room),
    .stream_start_i      (stream_start),
    .stream_part_i       (stream_part),
    .stream_tag_i        (stream_tag),
    .stream_seed_addr_i  (stream_seed_addr),
    .stream_seed_words_i (stream_seed_words),
    .stream_mask_addr_i  (stream_mask_addr),
    .stream_mask_beats_i (stream_mask_beats),
    .stream_exp_addr_i   (stream_exp_addr),
    .stream_exp_words_i  (stream_exp_words),
    .stream_stop_i       (stream_stop),
    .stream_stop_part_i  (stream_stop_part),
    .data_valid_o        (data_valid),
    .data_part_o         (data_part),
    .data_msg_o          (data_msg),
    .data_room_i         (data_room),
    .mask_done_o         (mask_done),
    .seed_credit_i       (seed_credit),
    .exp_credit_i        (exp_credit),
    .credit_part_i       (credit_part),
    .credit_count_i      (credit_count),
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

  // ===========================================================================
  // Bus properties
  // ===========================================================================

  a_rready_high: assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rready)
    else $error("RREADY low while RVALID");
  a_ar_attr: assert property (@(posedge clk) disable iff (!rst_n)
                              arvalid |-> (arcache == 4'b0010) && (arprot == 3'b010))
    else $error("AR attributes");
  a_aw_attr: assert property (@(posedge clk) disable iff (!rst_n)
                              awvalid |-> (awcache == 4'b0010) && (awprot == 3'b010) &&
                                          (awlen == 8'd3) && (awid == '0))
    else $error("AW attributes");
  a_wstrb: assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> (wstrb == 8'hFF))
    else $error("WSTRB not all ones");

  // Outputs that start a transfer stay low while the reset is asserted. They
  // are sampled once the edge has settled, so that a reset asserted at the
  // same edge, as at time zero, has acted.
  always @(posedge clk) begin
    #0.01;
    if (!rst_n && (arvalid || awvalid || wvalid || rready || bready || desc_valid || data_valid ||
                   read_err)) begin
      fail("a port is active during reset");
    end
  end

  function automatic void fail(input string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  // ===========================================================================
  // Session model
  // ===========================================================================

  typedef enum int {
    P_WAIT,
    P_DESC_REQ,
    P_DESC_WAIT,
    P_START,
    P_RUN,
    P_STOP,
    P_DRAIN,
    P_DONE
  } part_state_e;

  // Expected contents of one session's four reads
  class session_c;
    int unsigned part;
    int unsigned index;
    logic [3:0]  tag;
    logic [31:0] desc_addr;
    logic [31:0] mask_addr;
    logic [31:0] seed_addr;
    logic [31:0] exp_addr;
    int unsigned mask_beats;
    int unsigned seed_words;
    int unsigned exp_words;

    // Error placement: kind 0 none, 1 descriptor, 2 mask, 3 seed, 4 expected
    int unsigned err_kind;
    int unsigned err_index;

    int unsigned desc_got;
    int unsigned mask_got;
    int unsigned seed_got;
    int unsigned exp_got;
    int unsigned seed_held;
    int unsigned exp_held;
    bit          err_seen;
    bit          desc_failed;
    bit          stopped;

    // Memory descriptor: memories, words read in all (the first read is
    // eight words), and the state of the request for the rest: 0 none, 1 to
    // send, 2 on the request port, 3 taken
    bit          memory;
    int unsigned mcount;
    int unsigned total;
    int unsigned more_state;
    longint      stop_cycle;
    longint      deadline;
    longint      stop_at;

    function new(input int unsigned part_in, input int unsigned index_in, input rand_src rng,
                 input bit with_error);
      logic [31:0] region;
      part       = part_in;
      index      = index_in;
      region     = 32'h1000_0000 + ((part * 8 + index) << 16);
      tag        = 4'(rng.next());
      desc_addr  = region + 32'(rng.range(0, 63) * 64);
      mask_addr  = region + 32'h1000 + near_page(rng, 32'h800);
      seed_addr  = region + 32'h2000 + near_page(rng, 32'h1000);
      exp_addr   = region + 32'h8000 + near_page(rng, 32'h800);
      mask_beats = rng.chance(30) ? 0 : rng.range(1, 64);
      if (rng.chance(15)) begin
        mask_beats = 256;
      end
      seed_words = rng.chance(10) ? 0 : rng.range(1, 1300);
      exp_words  = rng.chance(10) ? 0 : rng.range(1, 90);
      err_kind   = 0;
      err_index  = 0;
      if (with_error) begin
        err_kind = rng.range(1, 4);
        case (err_kind)
          1: err_index = rng.range(0, 7);
          2: if (mask_beats == 0) err_kind = 0; else err_index = rng.range(0, mask_beats - 1);
          3: if (seed_words == 0) err_kind = 0; else err_index = rng.range(0, seed_words - 1);
          default: if (exp_words == 0) err_kind = 0; else err_index = rng.range(0, exp_words - 1);
        endcase
      end
    endfunction

    // An offset that often lands just before a 4 KB boundary
    static function logic [31:0] near_page(input rand_src rng, input logic [31:0] span);
      if (rng.chance(40)) begin
        return 32'h1000 - 32'(rng.range(1, 20) * 8);
      end
      return 32'(rng.range(0, span / 8 - 1) * 8);
    endfunction

    function logic [31:0] err_addr();
      case (err_kind)
        1: return desc_addr + 32'(err_index * 8);
        2: return mask_addr + 32'(err_index * 8);
        3: return seed_addr + 32'(err_index * 8);
        4: return exp_addr + 32'(err_index * 8);
        default: return '0;
      endcase
    endfunction

    function bit stream_error();
      return err_kind >= 2;
    endfunction

    function bit complete();
      return (mask_got == mask_beats) && (seed_got == seed_words) && (exp_got == exp_words);
    endfunction
  endclass

  part_state_e state   [NUM_PART];
  session_c    current [NUM_PART];
  int unsigned started [NUM_PART];
  int unsigned wait_left [NUM_PART];
  int unsigned room_pct [NUM_PART];
  int unsigned blocked [NUM_PART];
  int unsigned credit_pct;
  bit          full_rate;
  longint      busy_cycles;
  longint      busy_beats;
  int unsigned stop_pct;
  int unsigned error_pct;
  int unsigned sessions_done;
  int unsigned read_errors_seen;
  int unsigned desc_errors_seen;
  int unsigned stops_early;

  function automatic void reset_model();
    for (int p = 0; p < NUM_PART; p++) begin
      state[p]     = P_WAIT;
      current[p]   = null;
      started[p]   = 0;
      wait_left[p] = rng.range(0, 200);
      room_pct[p]  = full_rate ? 100 : rng.range(15, 100);
      blocked[p]   = 0;
    end
  endfunction

  function automatic void new_session(input int p);
    current[p] = new(p, started[p], rng, rng.chance(error_pct));
    order_shape(p);
    forward_shape(p);
    mdesc_shape(p);
    started[p]++;
    if (current[p].err_kind != 0) begin
      logic [31:0] addr;
      addr = current[p].err_addr();
      u_mem.add_error(longint'(addr), longint'(addr) + 8, rng.chance(50) ? 2'b10 : 2'b11, 1'b1, 1'b0);
    end
    state[p] = P_DESC_REQ;
  endfunction

  // ===========================================================================
  // Checks on every word the DUT hands over
  // ===========================================================================

  function automatic void check_desc();
    session_c s;
    logic [63:0] expect_word;
    bit          expect_err;
    bit          after_err;
    s = current[desc_part];
    // A descriptor word picked in the cycle of the stop is given in the next
    if ((s == null) || !((state[desc_part] == P_DESC_WAIT) ||
                         (s.memory && s.stopped && (cycle <= s.stop_cycle + 1)))) begin
      fail($sformatf("descriptor word for partition %0d not waiting (state %0d%s)", desc_part,
                     state[desc_part], (s == null) ? "" :
                     $sformatf(", memory %0d, word %0d of %0d, stop at %0d, cycle %0d", s.memory,
                               s.desc_got, s.total, s.stop_cycle, cycle)));
      return;
    end
    // A held word is given only after a cycle in which the partition had room
    if (s.memory && !desc_room_prev[desc_part]) begin
      fail($sformatf("part %0d memory descriptor word %0d given without room", desc_part, s.desc_got));
    end
    after_err   = s.memory && (s.err_kind == 1) && (s.desc_got > s.err_index);
    expect_err  = (s.err_kind == 1) && (s.memory ? (s.desc_got == s.err_index) : (s.desc_got >= s.err_index));
    expect_word = expect_err ? 64'd0 : pattern(s.desc_addr + 32'(s.desc_got * 8));
    checks++;
    if (!after_err && ((desc_index != DESC_IDX_W'(s.desc_got)) || (desc_word != expect_word) ||
                       (desc_err != expect_err))) begin
      fail($sformatf("part %0d descriptor beat %0d: index %0d word %h err %0d, expected %h err %0d",
                     desc_part, s.desc_got, desc_index, desc_word, desc_err, expect_word, expect_err));
    end
    s.desc_got++;
    if (s.memory) begin
      mdesc_words++;
      if (state[desc_part] != P_DESC_WAIT) begin
        // A word given in the cycle of the stop
      end else if (desc_err) begin
        desc_errors_seen++;
        s.desc_failed = 1'b1;
        state[desc_part] = P_STOP;
      end else begin
        if ((s.desc_got == 1) && (s.mcount > 2)) begin
          s.more_state = 1;
        end
        if (s.desc_got == s.total) begin
          mdesc_done++;
          state[desc_part] = P_STOP;
        end
      end
      return;
    end
    if (s.desc_got == DESC_WORDS) begin
      if (s.err_kind == 1) begin
        desc_errors_seen++;
        s.desc_failed = 1'b1;
        state[desc_part] = P_DRAIN;
      end else begin
        state[desc_part] = P_START;
      end
      s.deadline = cycle + 100000;
    end
  endfunction

  function automatic void check_data();
    session_c    s;
    int unsigned got;
    int unsigned total;
    logic [31:0] base;
    int unsigned kind;
    s = current[data_part];
    // A word taken in the cycle in which the stop is seen is allowed
    if ((s == null) || !(state[data_part] inside {P_RUN, P_STOP, P_DRAIN}) ||
        (s.stopped && (cycle > s.stop_cycle)) || ((state[data_part] == P_DRAIN) && !s.stopped)) begin
      fail($sformatf("data word for partition %0d after its streams ended (state %0d tag %0d)", data_part,
                     state[data_part], data_msg.tag));
      return;
    end
    if (data_msg.tag != s.tag) begin
      fail($sformatf("part %0d tag %0d, expected %0d", data_part, data_msg.tag, s.tag));
    end
    case (data_msg.kind)
      4'(DN_MASK): begin
        kind = 2;
        got  = s.mask_got;
        total = s.mask_beats;
        base = s.mask_addr;
        s.mask_got++;
      end
      4'(DN_SEED): begin
        kind = 3;
        got  = s.seed_got;
        total = s.seed_words;
        base = s.seed_addr;
        s.seed_got++;
        s.seed_held++;
        if (s.seed_held > SEED_LIMIT) begin
          fail($sformatf("part %0d holds %0d seed words", data_part, s.seed_held));
        end
      end
      4'(DN_EXPECTED): begin
        kind = 4;
        got  = s.exp_got;
        total = s.exp_words;
        base = s.exp_addr;
        s.exp_got++;
        s.exp_held++;
        if (s.exp_held > EXP_LIMIT) begin
          fail($sformatf("part %0d holds %0d expected words", data_part, s.exp_held));
        end
      end
      default: begin
        fail($sformatf("part %0d message kind %0d", data_part, data_msg.kind));
        return;
      end
    endcase
    checks++;
    if ((kind != 2) && (s.mask_got != s.mask_beats)) begin
      fail($sformatf("part %0d stream word before the last mask beat", data_part));
    end
    if (got >= total) begin
      fail($sformatf("part %0d kind %0d word %0d beyond %0d", data_part, kind, got, total));
    end else if ((s.err_kind == kind) && (got >= s.err_index)) begin
      fail($sformatf("part %0d kind %0d word %0d at or after the error beat %0d", data_part, kind, got,
                     s.err_index));
    end else if (data_msg.payload != pattern(base + 32'(got * 8))) begin
      fail($sformatf("part %0d kind %0d word %0d: %h, expected %h", data_part, kind, got,
                     data_msg.payload, pattern(base + 32'(got * 8))));
    end
  endfunction

  // ===========================================================================
  // Session-side stand-in
  // ===========================================================================

  int unsigned rotate;
  bit          first_after_reset;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Words and events of the cycle that ends here. No word of a session
      // may be taken once its read error is reported.
      if (read_err) begin
        session_c s;
        s = current[read_err_part];
        if ((s == null) || !s.stream_error() || s.err_seen || (state[read_err_part] != P_RUN)) begin
          fail($sformatf("unexpected read error for partition %0d", read_err_part));
        end else begin
          // The stop follows some time later, as the session table needs
          // time to end the session
          s.err_seen = 1'b1;
          s.stop_at  = cycle + rng.range(1, 300);
          read_errors_seen++;
        end
      end
      if (desc_valid) begin
        check_desc();
      end
      if (data_valid && data_room[data_part]) begin
        if ((current[data_part] != null) && current[data_part].err_seen) begin
          fail($sformatf("part %0d word taken after its read error", data_part));
        end
        check_data();
      end

      for (int p = 0; p < NUM_PART; p++) begin
        if (mask_done[p] && (state[p] == P_RUN) && (current[p].mask_got != current[p].mask_beats)) begin
          fail($sformatf("part %0d mask_done after %0d of %0d beats", p, current[p].mask_got,
                         current[p].mask_beats));
        end
      end

      // Requests made in the first cycle after a reset must be taken in it
      if (first_after_reset) begin
        first_after_reset = 1'b0;
        checks++;
        if (!(desc_req && desc_req_ready && wr_req_valid && wr_req_ready)) begin
          fail("a request in the first cycle after reset was not taken");
        end
      end

      // Handshakes of the requests driven in the cycle that ends here
      if (desc_req && desc_req_ready) begin
        desc_req <= 1'b0;
      end
      stream_start <= 1'b0;
      stream_stop  <= 1'b0;
      seed_credit  <= 1'b0;
      exp_credit   <= 1'b0;

      for (int k = 0; k < NUM_PART; k++) begin
        int p;
        p = (k + rotate) % NUM_PART;
        case (state[p])
          P_WAIT: begin
            if (wait_left[p] != 0) begin
              wait_left[p]--;
            end else if (started[p] < sessions) begin
              new_session(p);
            end else begin
              state[p] = P_DONE;
            end
          end
          P_DESC_WAIT: begin
            if (current[p].memory && (cycle > current[p].deadline)) begin
              fail($sformatf("part %0d memory descriptor stalled after %0d of %0d words", p,
                             current[p].desc_got, current[p].total));
              state[p] = P_STOP;
            end
          end
          P_RUN: begin
            session_c s;
            s = current[p];
            if (s.complete() && mask_done[p] && !s.stream_error()) begin
              state[p] = P_STOP;
            end else if ((s.stop_at != 0) && (cycle >= s.stop_at)) begin
              stops_early++;
              state[p] = P_STOP;
            end else if (cycle > s.deadline) begin
              fail($sformatf("part %0d stalled: mask %0d/%0d seed %0d/%0d exp %0d/%0d held %0d/%0d", p,
                             s.mask_got, s.mask_beats, s.seed_got, s.seed_words, s.exp_got, s.exp_words,
                             s.seed_held, s.exp_held));
              state[p] = P_STOP;
            end
          end
          P_DRAIN: begin
            // reads_idle_o reflects a stop from the second cycle after it
            if (reads_idle[p] && (!current[p].stopped || (cycle > current[p].stop_cycle))) begin
              sessions_done++;
              wait_left[p] = rng.range(0, 50);
              state[p]     = P_WAIT;
            end else if (cycle > current[p].deadline) begin
              fail($sformatf("part %0d reads never went idle", p));
              state[p] = P_WAIT;
            end
          end
          default: ;
        endcase
      end

      // One descriptor request, start, stop and credit return per cycle. The
      // rest of a memory descriptor is asked for once its word 0 has come.
      if (desc_req && desc_req_ready && (more_driving >= 0)) begin
        current[more_driving].more_state = 3;
        more_driving = -1;
      end
      if (!desc_req || desc_req_ready) begin
        for (int k = 0; k < NUM_PART; k++) begin
          int p;
          p = (k + rotate) % NUM_PART;
          if (state[p] == P_DESC_REQ) begin
            // Low address bits below the 64-byte alignment must be ignored
            desc_req       <= 1'b1;
            desc_req_part  <= PART_W'(p);
            desc_req_addr  <= current[p].desc_addr | (rng.chance(20) ? 32'(rng.range(1, 63)) : 32'd0);
            desc_req_len   <= DESC_IDX_W'(DESC_WORDS);
            desc_req_first <= '0;
            desc_req_hold  <= current[p].memory;
            state[p]       = P_DESC_WAIT;
            current[p].deadline = cycle + 100000;
            break;
          end
          if ((current[p] != null) && (state[p] == P_DESC_WAIT) && (current[p].more_state == 1)) begin
            desc_req       <= 1'b1;
            desc_req_part  <= PART_W'(p);
            desc_req_addr  <= current[p].desc_addr + 32'd64;
            desc_req_len   <= DESC_IDX_W'(current[p].total - DESC_WORDS);
            desc_req_first <= DESC_IDX_W'(DESC_WORDS);
            desc_req_hold  <= 1'b1;
            current[p].more_state = 2;
            more_driving = p;
            break;
          end
        end
      end
      for (int k = 0; k < NUM_PART; k++) begin
        int p;
        p = (k + rotate) % NUM_PART;
        if (state[p] == P_START) begin
          stream_start      <= 1'b1;
          stream_part       <= PART_W'(p);
          stream_tag        <= current[p].tag;
          stream_mask_addr  <= current[p].mask_addr;
          stream_mask_beats <= MASK_BEATS_W'(current[p].mask_beats);
          stream_seed_addr  <= current[p].seed_addr;
          stream_seed_words <= WORDS_W'(current[p].seed_words);
          stream_exp_addr   <= current[p].exp_addr;
          stream_exp_words  <= WORDS_W'(current[p].exp_words);
          current[p].deadline = cycle + 200000;
          current[p].stop_at  = rng.chance(stop_pct) ? cycle + rng.range(1, 4000) : 0;
          state[p] = P_RUN;
          break;
        end
      end
      for (int k = 0; k < NUM_PART; k++) begin
        int p;
        p = (k + rotate) % NUM_PART;
        if ((state[p] == P_STOP) && (current[p].more_state == 1)) begin
          current[p].more_state = 0;
        end
        if ((state[p] == P_STOP) && (current[p].more_state != 2)) begin
          stream_stop         <= 1'b1;
          stream_stop_part    <= PART_W'(p);
          current[p].stopped   = 1'b1;
          current[p].stop_cycle = cycle + 1;
          current[p].deadline  = cycle + 20000;
          state[p] = P_DRAIN;
          break;
        end
      end
      if (rng.chance(credit_pct)) begin
        for (int k = 0; k < NUM_PART; k++) begin
          int p;
          session_c s;
          p = (k + rotate) % NUM_PART;
          s = current[p];
          if ((state[p] == P_RUN) && ((s.seed_held != 0) || (s.exp_held != 0))) begin
            int unsigned count;
            credit_part <= PART_W'(p);
            if ((s.seed_held != 0) && ((s.exp_held == 0) || rng.chance(50))) begin
              count = full_rate ? s.seed_held : rng.range(1, s.seed_held);
              s.seed_held -= count;
              seed_credit <= 1'b1;
            end else begin
              count = full_rate ? s.exp_held : rng.range(1, s.exp_held);
              s.exp_held -= count;
              exp_credit <= 1'b1;
            end
            credit_count <= 16'(count);
            break;
          end
        end
      end

      // Room for held descriptor words
      desc_room_prev = desc_room;
      if (mdesc_test) begin
        for (int p = 0; p < NUM_PART; p++) begin
          desc_room[p] <= rng.chance(desc_room_pct);
        end
      end

      // Link room, with some partitions slow and some blocked for a while
      for (int p = 0; p < NUM_PART; p++) begin
        if (blocked[p] != 0) begin
          blocked[p]--;
          data_room[p] <= 1'b0;
        end else begin
          data_room[p] <= rng.chance(room_pct[p]);
        end
      end
      if (!full_rate && (rng.range(0, 9999) < 5)) begin
        blocked[rng.range(0, NUM_PART - 1)] = rng.range(100, 3000);
      end
      rotate = rng.range(0, NUM_PART - 1);
    end
  end

  // ===========================================================================
  // R channel use while at least four sessions stream
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned streaming;
      streaming = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        if ((state[p] == P_RUN) && (current[p].seed_got + 64 < current[p].seed_words)) begin
          streaming++;
        end
      end
      if (streaming >= 4) begin
        busy_cycles++;
        busy_beats += (rvalid && rready) ? 1 : 0;
      end
    end
  end

  // ===========================================================================
  // Descriptor reads go first
  // ===========================================================================

  // A descriptor request taken at cycle A may wait for a free slot and an
  // empty AR register, but from cycle A + 2 on the next new read address
  // must be its own.
  typedef struct {
    int unsigned part;
    logic [31:0] addr;
    int unsigned words;
    longint      taken;
  } desc_pending_t;

  desc_pending_t desc_pending[$];
  logic          ar_held = 1'b0;
  int unsigned   desc_first_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_pending.delete();
      ar_held <= 1'b0;
    end else begin
      // A request of more words than one read is followed by its other
      // reads, in address order, before any stream read
      if (arvalid && !ar_held) begin
        if ((desc_pending.size() != 0) && (araddr == desc_pending[0].addr)) begin
          if (desc_pending[0].words > int'(arlen) + 1) begin
            desc_pending[0].words -= int'(arlen) + 1;
            desc_pending[0].addr  += 32'((int'(arlen) + 1) * 8);
          end else begin
            void'(desc_pending.pop_front());
          end
        end else if ((desc_pending.size() != 0) && (cycle >= desc_pending[0].taken + 2)) begin
          fail($sformatf("stream read %h issued ahead of the descriptor at %h", araddr,
                         desc_pending[0].addr));
        end else if (desc_pending.size() != 0) begin
          desc_first_checks++;
        end
      end
      if (desc_req && desc_req_ready) begin
        desc_pending_t d;
        d.part  = int'(desc_req_part);
        d.addr  = {desc_req_addr[31:6], 6'd0};
        d.words = int'(desc_req_len);
        d.taken = cycle;
        desc_pending.push_back(d);
      end
      // A stop cancels the reads of a descriptor not yet issued
      if (stream_stop) begin
        for (int i = desc_pending.size() - 1; i >= 0; i--) begin
          if (desc_pending[i].part == int'(stream_stop_part)) begin
            desc_pending.delete(i);
          end
        end
      end
      ar_held <= arvalid && !arready;
    end
  end

  // ===========================================================================
  // Record writes
  // ===========================================================================

  typedef struct {
    logic [31:0]  addr;
    logic [255:0] data;
    bit           err;
  } write_t;

  write_t      write_queue[$];
  int unsigned writes_left;
  int unsigned writes_checked;
  int unsigned write_errors_seen;
  write_t      pending_write;
  int unsigned write_serial = 1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_req_valid && wr_req_ready) begin
        write_queue.push_back(pending_write);
        wr_req_valid <= 1'b0;
      end
      if (wr_resp_valid) begin
        if (write_queue.size() == 0) begin
          fail("write response with no write outstanding");
        end else begin
          write_t w;
          w = write_queue.pop_front();
          checks++;
          if (wr_resp_err != w.err) begin
            fail($sformatf("write %h response error %0d, expected %0d", w.addr, wr_resp_err, w.err));
          end
          if (w.err) begin
            write_errors_seen++;
          end else begin
            for (int b = 0; b < RECORD_BEATS; b++) begin
              if (u_mem.read_word(longint'(w.addr) + 8 * b) != w.data[64*b +: 64]) begin
                fail($sformatf("record at %h beat %0d: %h, expected %h", w.addr, b,
                               u_mem.read_word(longint'(w.addr) + 8 * b), w.data[64*b +: 64]));
              end
            end
          end
          writes_checked++;
        end
      end
      if ((!wr_req_valid || wr_req_ready) && (writes_left != 0) && rng.chance(5)) begin
        write_t w;
        w.addr = 32'h4000_0000 + 32'(write_serial * 32);
        write_serial++;
        w.data = {rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(),
                  rng.next()};
        w.err  = rng.chance(error_pct);
        if (w.err) begin
          u_mem.add_error(longint'(w.addr), longint'(w.addr) + 32, 2'b10, 1'b0, 1'b1);
        end
        pending_write = w;
        wr_req_valid <= 1'b1;
        wr_req_addr  <= w.addr;
        wr_req_data  <= w.data;
        writes_left--;
      end
    end
  end

  `include "tb_lhs_dma_order.svh"
  `include "tb_lhs_dma_forward.svh"
  `include "tb_lhs_dma_mdesc.svh"

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic bit all_done();
    for (int p = 0; p < NUM_PART; p++) begin
      if (state[p] != P_DONE) begin
        return 1'b0;
      end
    end
    return (writes_left == 0) && (write_queue.size() == 0) && !wr_req_valid;
  endfunction

  task automatic apply_reset(input int unsigned length);
    rst_n        = 1'b0;
    desc_req     = 1'b0;
    stream_start = 1'b0;
    stream_stop  = 1'b0;
    seed_credit  = 1'b0;
    exp_credit   = 1'b0;
    wr_req_valid = 1'b0;
    data_room    = '0;
    write_queue.delete();
    u_mem.clear_errors();
    repeat (length) @(posedge clk);
    reset_model();
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    void'($value$plusargs("sessions=%d", sessions));
    rng = new(seed);
    u_mem.set_seed(seed * 7 + 3);

    credit_pct  = 60;
    stop_pct    = 0;
    error_pct   = 0;
    writes_left = 40;
    case (test_name)
      "basic": ;
      "error": begin
        error_pct = 35;
        sessions  = 3;
      end
      "stop": begin
        stop_pct = 60;
        sessions = 3;
      end
      "slow": begin
        u_mem.ar_ready_pct = 20;
        u_mem.r_valid_pct  = 30;
        u_mem.lat_max      = 120;
        credit_pct         = 10;
        sessions           = 1;
      end
      "rate": begin
        full_rate  = 1'b1;
        credit_pct = 100;
        sessions   = 1;
      end
      "reset": begin
        error_pct = 10;
        stop_pct  = 20;
      end
      "order": begin
        full_rate  = 1'b1;
        sessions   = 1;
        order_test = 1'b1;
      end
      "forward": begin
        full_rate          = 1'b1;
        credit_pct         = 100;
        sessions           = 1;
        u_mem.r_valid_pct  = 100;
        forward_test       = 1'b1;
      end
      "mdesc": begin
        mdesc_test = 1'b1;
        error_pct  = 10;
        stop_pct   = 10;
        sessions   = 3;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    reset_model();
    order_setup();
    forward_setup();
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    if (test_name == "reset") begin
      // Two resets in mid-traffic, each followed by a descriptor request and a
      // record write in the first cycle after the reset ends
      for (int r = 0; r < 2; r++) begin
        repeat (rng.range(3000, 9000)) @(posedge clk);
        #0.5;
        apply_reset(rng.range(1, 6));
        for (int p = 0; p < NUM_PART; p++) begin
          wait_left[p] = 0;
        end
        writes_left   = 40;
        pending_write.addr = 32'h4000_0000;
        pending_write.data = {8{32'hC0FF_EE00 + 32'(r)}};
        pending_write.err  = 1'b0;
        wr_req_valid  = 1'b1;
        wr_req_addr   = pending_write.addr;
        wr_req_data   = pending_write.data;
        current[0]    = new(0, 0, rng, 1'b0);
        started[0]    = 1;
        desc_req      = 1'b1;
        desc_req_part = '0;
        desc_req_addr = current[0].desc_addr;
        state[0]      = P_DESC_WAIT;
        first_after_reset = 1'b1;
        #0.5 rst_n = 1'b1;
      end
    end

    while (!all_done() && (cycle < WATCHDOG)) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);

    if (cycle >= WATCHDOG) begin
      fail("watchdog expired");
    end
    for (int p = 0; p < NUM_PART; p++) begin
      if (!reads_idle[p]) begin
        fail($sformatf("partition %0d not idle at the end", p));
      end
    end
    if (u_mem.protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    end
    if (u_mem.reads_open() != 0) begin
      fail($sformatf("%0d reads still open", u_mem.reads_open()));
    end
    if ((test_name == "basic") && (u_mem.most_reads != AXI_MAX_OUTST)) begin
      fail($sformatf("at most %0d reads were outstanding", u_mem.most_reads));
    end
    if ((test_name == "basic") && ((u_mem.interleaved == 0) || (u_mem.out_of_order == 0))) begin
      fail("no interleaved or out-of-order read data");
    end
    if ((test_name == "error") && ((read_errors_seen == 0) || (desc_errors_seen == 0) ||
                                   (write_errors_seen == 0))) begin
      fail("error test saw no read, descriptor or write error");
    end
    // The memory offers a beat in 80% of cycles, and the manager must keep
    // the R channel at least 70% busy with four reads in flight.
    if ((test_name == "rate") && ((busy_cycles < 5000) || (busy_beats * 100 < busy_cycles * 70))) begin
      fail($sformatf("R channel busy %0d of %0d cycles", busy_beats, busy_cycles));
    end
    if ((test_name == "stop") && (stops_early == 0)) begin
      fail("stop test stopped no session early");
    end
    for (int p = 0; p < NUM_PART; p++) begin
      if ((current[p] != null) && current[p].stream_error() && !current[p].err_seen &&
          !current[p].stopped) begin
        fail($sformatf("partition %0d read error never reported", p));
      end
    end

    order_finish();
    forward_finish();
    mdesc_finish();
    $display("R channel busy %0d of %0d cycles with four or more sessions streaming", busy_beats, busy_cycles);
    $display("%s: %0d sessions, %0d words checked, %0d writes, most reads %0d, read errors %0d, desc errors %0d, write errors %0d, early stops %0d",
             test_name, sessions_done, checks, writes_checked, u_mem.most_reads, read_errors_seen,
             desc_errors_seen, write_errors_seen, stops_early);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

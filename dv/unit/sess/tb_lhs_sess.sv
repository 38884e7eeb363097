// =============================================================================
// tb_lhs_sess.sv
// Session table against engine, memory and token stand-ins
// =============================================================================

`include "lhs_tb_clock.svh"

// Waits up to 6,000 central cycles for a condition, then checks it
`define SESS_WAIT(cond, text)                                                 \
  begin                                                                       \
    automatic int guard_ = 0;                                                 \
    while (!(cond) && guard_ < 6000) begin                                    \
      @(posedge clk);                                                         \
      guard_++;                                                               \
    end                                                                       \
    check((cond), text);                                                      \
  end

module tb_lhs_sess;
  import lhs_pkg::*;
  import lhs_dma_pkg::DESC_IDX_W;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic                clk;
  logic                rst_n;
  logic [NUM_PART-1:0] eng_clk;
  logic [NUM_PART-1:0] eng_rst_n;
  int                  errors = 0;
  int                  seed;
  string               test_name;

  `LHS_TB_CLOCK(clk, 5)

  // Resets are asserted at time zero, ahead of the rising edge that a
  // simulator may give every clock at time zero
  initial begin
    rst_n     = 1'b0;
    eng_rst_n = '0;
  end

  for (genvar p = 0; p < NUM_PART; p++) begin : g_eng_clk
    initial begin
      eng_clk[p] = 1'b0;
      #(p % 3);
      forever begin
        #(2 + (p % 2)) eng_clk[p] = ~eng_clk[p];
      end
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  function automatic void check(bit ok, string text);
    if (!ok) begin
      fail(text);
    end
  endfunction

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  link_fwd_t        [NUM_PART-1:0] down_fwd;
  link_bwd_t        [NUM_PART-1:0] down_bwd;
  link_fwd_t        [NUM_PART-1:0] up_fwd;
  link_bwd_t        [NUM_PART-1:0] up_bwd;
  logic                            admit_i;
  logic             [PART_W-1:0]   admit_part_i;
  lhs_cmd_t                        admit_cmd_i;
  logic             [NUM_PART-1:0] rate_req_i;
  rate_msg_t        [NUM_PART-1:0] rate_msg_i;
  logic             [NUM_PART-1:0] rate_ready_o;
  logic             [NUM_PART-1:0] iso_ready_o;
  logic             [NUM_PART-1:0] rate_done_o;
  rate_msg_t        [NUM_PART-1:0] rate_done_msg_o;
  logic             [NUM_PART-1:0] stall_o;
  logic [NUM_PART-1:0][SEQ_W-1:0]  stall_epoch_o;
  logic             [NUM_PART-1:0] loaded_o;
  logic             [NUM_PART-1:0] end_o;
  logic             [NUM_PART-1:0] row_idle_o;
  logic             [NUM_PART-1:0] active_o;
  logic                            sw_abort_i;
  logic             [PART_W-1:0]   sw_abort_part_i;
  logic                            sw_release_i;
  logic             [PART_W-1:0]   sw_release_part_i;
  lhs_part_status_t [NUM_PART-1:0] part_status_o;
  logic             [NUM_PART-1:0] unverified_o;
  lhs_events_t                     events_o;
  logic                            desc_req_o;
  logic             [PART_W-1:0]   desc_req_part_o;
  logic             [AXI_ADDR_W-1:0] desc_req_addr_o;
  logic             [DESC_IDX_W-1:0] desc_req_len_o;
  logic             [DESC_IDX_W-1:0] desc_req_first_o;
  logic                            desc_req_hold_o;
  logic                            desc_req_ready_i;
  logic                            desc_valid_i;
  logic             [PART_W-1:0]   desc_part_i;
  logic             [63:0]         desc_word_i;
  logic             [DESC_IDX_W-1:0] desc_index_i;
  logic                            desc_err_i;
  logic             [NUM_PART-1:0] desc_room_o;
  logic                            stream_start_o;
  logic             [PART_W-1:0]   stream_part_o;
  logic             [TAG_W-1:0]    stream_tag_o;
  logic             [AXI_ADDR_W-1:0] stream_seed_addr_o;
  logic             [21:0]         stream_seed_words_o;
  logic             [AXI_ADDR_W-1:0] stream_mask_addr_o;
  logic             [8:0]          stream_mask_beats_o;
  logic             [AXI_ADDR_W-1:0] stream_exp_addr_o;
  logic             [21:0]         stream_exp_words_o;
  logic                            data_valid_i;
  logic             [PART_W-1:0]   data_part_i;
  lhs_msg_t                        data_msg_i;
  logic             [NUM_PART-1:0] data_room_o;
  logic             [NUM_PART-1:0] mask_done_i;
  logic                            seed_credit_o;
  logic                            exp_credit_o;
  logic             [PART_W-1:0]   credit_part_o;
  logic             [15:0]         credit_count_o;
  logic                            read_err_i;
  logic             [PART_W-1:0]   read_err_part_i;
  logic             [NUM_PART-1:0] reads_idle_i;
  logic                            stream_stop_o;
  logic             [PART_W-1:0]   stream_stop_part_o;
  logic                            rec_valid_o;
  lhs_record_t                     rec_o;
  logic                            rec_memory_o;
  logic                            rec_ready_i;

  lhs_sess u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .down_fwd_o          (down_fwd),
    .down_bwd_i          (down_bwd),
    .up_fwd_i            (up_fwd),
    .up_bwd_o            (up_bwd),
    .admit_i             (admit_i),
    .admit_part_i        (admit_part_i),
    .admit_cmd_i         (admit_cmd_i),
    .rate_req_i          (rate_req_i),
    .rate_msg_i          (rate_msg_i),
    .rate_ready_o        (rate_ready_o),
    .iso_ready_o         (iso_ready_o),
    .rate_done_o         (rate_done_o),
    .rate_done_msg_o     (rate_done_msg_o),
    .stall_o             (stall_o),
    .stall_epoch_o       (stall_epoch_o),
    .loaded_o            (loaded_o),
    .end_o               (end_o),
    .row_idle_o          (row_idle_o),
    .active_o            (active_o),
    .sw_abort_i          (sw_abort_i),
    .sw_abort_part_i     (sw_abort_part_i),
    .sw_release_i        (sw_release_i),
    .sw_release_part_i   (sw_release_part_i),
    .part_status_o       (part_status_o),
    .unverified_o        (unverified_o),
    .events_o            (events_o),
    .desc_req_o          (desc_req_o),
    .desc_req_part_o     (desc_req_part_o),
    .desc_req_addr_o     (desc_req_addr_o),
    .desc_req_len_o      (desc_req_len_o),
    .desc_req_first_o    (desc_req_first_o),
    .desc_req_hold_o     (desc_req_hold_o),
    .desc_req_ready_i    (desc_req_ready_i),
    .desc_valid_i        (desc_valid_i),
    .desc_part_i         (desc_part_i),
    .desc_word_i         (desc_word_i),
    .desc_index_i        (desc_index_i),
    .desc_err_i          (desc_err_i),
    .desc_room_o         (desc_room_o),
    .stream_start_o      (stream_start_o),
    .stream_part_o       (stream_part_o),
    .stream_tag_o        (stream_tag_o),
    .stream_seed_addr_o  (stream_seed_addr_o),
    .stream_seed_words_o (stream_seed_words_o),
    .stream_mask_addr_o  (stream_mask_addr_o),
    .stream_mask_beats_o (stream_mask_beats_o),
    .stream_exp_addr_o   (stream_exp_addr_o),
    .stream_exp_words_o  (stream_exp_words_o),
    .data_valid_i        (data_valid_i),
    .data_part_i         (data_part_i),
    .data_msg_i          (data_msg_i),
    .data_room_o         (data_room_o),
    .mask_done_i         (mask_done_i),
    .seed_credit_o       (seed_credit_o),
    .exp_credit_o        (exp_credit_o),
    .credit_part_o       (credit_part_o),
    .credit_count_o      (credit_count_o),
    .read_err_i          (read_err_i),
    .read_err_part_i     (read_err_part_i),
    .reads_idle_i        (reads_idle_i),
    .stream_stop_o       (stream_stop_o),
    .stream_stop_part_o  (stream_stop_part_o),
    .rec_valid_o         (rec_valid_o),
    .rec_o               (rec_o),
    .rec_memory_o        (rec_memory_o),
    .rec_ready_i         (rec_ready_i)
  );

  // ===========================================================================
  // Engine ends of the links
  // ===========================================================================

  virtual sess_eng_if vifs[NUM_PART];

  for (genvar p = 0; p < NUM_PART; p++) begin : g_eng
    sess_eng_if eif (
      .clk (eng_clk[p])
    );

    assign eif.rst_n = eng_rst_n[p];

    lhs_link_fifo_rd u_down (
      .clk_i      (eng_clk[p]),
      .rst_ni     (eng_rst_n[p]),
      .rd_valid_o (eif.dn_valid),
      .rd_data_o  (eif.dn_msg),
      .rd_ready_i (eif.dn_ready),
      .link_up_o  (eif.dn_up),
      .fwd_i      (down_fwd[p]),
      .bwd_o      (down_bwd[p])
    );

    lhs_link_fifo_wr u_up (
      .clk_i      (eng_clk[p]),
      .rst_ni     (eng_rst_n[p]),
      .wr_valid_i (eif.up_valid),
      .wr_data_i  (eif.up_msg),
      .wr_ready_o (eif.up_ready),
      .link_up_o  (eif.up_up),
      .fwd_o      (up_fwd[p]),
      .bwd_i      (up_bwd[p])
    );

    initial begin
      vifs[p] = eif;
    end
  end

  // ===========================================================================
  // Engine model
  // ===========================================================================

  localparam int OUT_NONE    = 0;
  localparam int OUT_DONE    = 1;
  localparam int OUT_ABORTED = 2;
  localparam int OUT_LOST    = 3;

  class eng_model;
    int                 part;
    virtual sess_eng_if vif;
    bit                 live;
    bit                 held;
    bit                 unverified;
    int                 unverified_sent;
    bit                 was_up;
    logic [TAG_W-1:0]   live_tag;
    lhs_msg_t           up_q[$];
    lhs_msg_t           rx[$];
    time                rx_time[$];
    int                 finish_req;
    bit                 finish_pass;
    logic [63:0]        result[RESULT_WORDS];
    int                 outcome;
    int                 iso_wait;
    int                 starts;
    int                 aborts_seen;
    int                 throttle_pct;
    bit                 auto_credit;

    // Memory session: results queued in memory order, credit, and every
    // result and credit seen
    bit                 memory;
    bit                 mem_hold;
    int                 mem_credit;
    int                 mem_total;
    int                 mem_sent;
    int                 mem_creds;
    int                 mem_stray_creds;
    logic [255:0]       mem_pend[$];
    logic [63:0]        mem_result_word;
    lhs_msg_t           sent_log[$];

    function new(int p, virtual sess_eng_if v);
      part         = p;
      vif          = v;
      live         = 1'b0;
      held         = 1'b0;
      unverified   = 1'b0;
      unverified_sent = 0;
      was_up       = 1'b0;
      live_tag     = '0;
      finish_req   = 0;
      outcome      = OUT_NONE;
      iso_wait     = -1;
      starts       = 0;
      aborts_seen  = 0;
      throttle_pct = 0;
      auto_credit  = 1'b1;
      memory       = 1'b0;
      mem_hold     = 1'b0;
      mem_credit   = 0;
      mem_total    = 0;
      mem_sent     = 0;
      mem_creds    = 0;
      mem_stray_creds = 0;
    endfunction

    // A memory result joins the queue as the engine finishes a memory
    function void mem_queue(logic [255:0] result);
      mem_pend.push_back(result);
      mem_total++;
    endfunction

    // Testing ends: one RESULT word, then DONE with the result count
    function void mem_finish(logic [63:0] word);
      live            = 1'b0;
      mem_result_word = word;
      push(UP_RESULT, live_tag, word);
      push(UP_DONE, live_tag, 64'(mem_total) << MEM_RESULTS_LSB);
      outcome = OUT_DONE;
    endfunction

    function void push(up_kind_e kind, logic [TAG_W-1:0] tag, logic [63:0] payload);
      lhs_msg_t msg;
      msg.kind    = 4'(kind);
      msg.tag     = tag;
      msg.payload = payload;
      up_q.push_back(msg);
      if (kind == UP_REPAIR || kind == UP_MEM_RESULT) begin
        sent_log.push_back(msg);
      end
    endfunction

    function void send_iso(iso_state_e state);
      iso_msg_t msg;
      msg       = '0;
      msg.state = state;
      msg.held  = held;
      msg.live  = live;
      msg.unverified = unverified;
      push(UP_ISO_STATUS, live_tag, 64'(msg));
    endfunction

    function void make_result(logic [TAG_W-1:0] tag, bit pass);
      lhs_record_t rec;
      rec             = '0;
      rec.signature   = {$urandom, $urandom};
      rec.flush_chain = 8'($urandom);
      rec.windows     = PATTERN_W'($urandom_range(1, 4000));
      rec.fail_window = pass ? NO_FAIL_WINDOW : PATTERN_W'($urandom_range(0, 100));
      rec.stalls      = 16'($urandom);
      rec.throttles   = 16'($urandom);
      rec.cycles      = $urandom;
      rec.patterns    = PATTERN_W'($urandom_range(1, 1 << 20));
      rec.flush_run   = 1'($urandom);
      rec.flush_pass  = 1'($urandom);
      rec.launch      = launch_e'($urandom_range(0, 1));
      rec.pass        = pass;
      rec.tag         = tag;
      rec.status      = pass ? STATUS_PASS : STATUS_FAIL;
      rec.part        = PART_W'(part);
      for (int i = 0; i < RESULT_WORDS; i++) begin
        result[i] = rec[64*i +: 64];
      end
    endfunction

    function void receive(lhs_msg_t msg);
      rate_msg_t rate;
      rx.push_back(msg);
      rx_time.push_back($time);
      unique case (dn_kind_e'(msg.kind))
        DN_START: begin
          if (live) begin
            $error("engine %0d: START while live", part);
          end
          live     = 1'b1;
          live_tag = msg.tag;
          starts++;
          memory     = msg.payload[7];
          mem_credit = 1;
          mem_total  = 0;
          mem_sent   = 0;
          mem_creds  = 0;
          mem_pend.delete();
          send_iso(ISO_QUIESCE);
          iso_wait = 3;
        end
        DN_MEM_CRED: begin
          if (memory && msg.tag == live_tag) begin
            mem_credit += int'(msg.payload[7:0]);
            mem_creds++;
          end else begin
            mem_stray_creds++;
          end
        end
        DN_SET_RATE: begin
          rate           = rate_msg_t'(msg.payload);
          rate.no_effect = !live;
          push(UP_RATE_DONE, msg.tag, 64'(rate));
        end
        DN_ABORT: begin
          aborts_seen++;
          if (live) begin
            live     = 1'b0;
            held     = 1'b1;
            outcome  = OUT_ABORTED;
            iso_wait = -1;
            send_iso(ISO_HELD);
            push(UP_ABORTED, live_tag, (memory ? (64'(mem_total) << MEM_RESULTS_LSB) : 64'd0)
                                       | {59'd0, 1'b0, msg.payload[3:0]});
          end else begin
            push(UP_ABORTED, msg.tag, {59'd0, 1'b1, msg.payload[3:0]});
          end
        end
        DN_RELEASE: begin
          held = 1'b0;
          send_iso(ISO_IDLE);
        end
        DN_SEED: begin
          if (auto_credit) begin
            push(UP_SEED_CRED, msg.tag, 64'd1);
          end
        end
        DN_EXPECTED: begin
          if (auto_credit) begin
            push(UP_EXP_CRED, msg.tag, 64'd1);
          end
        end
        default: begin
        end
      endcase
    endfunction

    task run();
      vif.dn_ready = 1'b1;
      vif.up_valid = 1'b0;
      vif.up_msg   = '0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (live) begin
            live    = 1'b0;
            held    = 1'b1;
            outcome = OUT_LOST;
          end
          mem_pend.delete();
          memory = 1'b0;
          up_q.delete();
          was_up       = 1'b0;
          iso_wait     = -1;
          finish_req   = 0;
          vif.up_valid <= 1'b0;
          vif.dn_ready <= 1'b1;
          continue;
        end

        // ISO_STATUS messages with the unverified flag, counted as they
        // enter the up FIFO
        if (vif.up_valid && vif.up_ready) begin
          automatic lhs_msg_t sent = up_q.pop_front();
          automatic iso_msg_t sent_iso = iso_msg_t'(sent.payload);
          if (up_kind_e'(sent.kind) == UP_ISO_STATUS && sent_iso.unverified) begin
            unverified_sent++;
          end
        end

        if (vif.dn_up && vif.up_up) begin
          if (!was_up) begin
            was_up = 1'b1;
            send_iso(held ? ISO_HELD : ISO_IDLE);
          end
        end else begin
          if (was_up && live) begin
            live    = 1'b0;
            held    = 1'b1;
            outcome = OUT_LOST;
          end
          was_up = 1'b0;
          up_q.delete();
          mem_pend.delete();
          memory = 1'b0;
        end

        if (vif.dn_valid && vif.dn_ready) begin
          receive(vif.dn_msg);
        end

        if (iso_wait == 0 && live) begin
          send_iso(ISO_READY);
        end
        if (iso_wait >= 0) begin
          iso_wait--;
        end

        // Queued results leave under credit, four words each
        if (memory && was_up && !mem_hold && mem_credit > 0 && mem_pend.size() > 0) begin
          automatic logic [255:0] result = mem_pend.pop_front();
          for (int i = 0; i < RECORD_BEATS; i++) begin
            push(UP_MEM_RESULT, live_tag, result[64*i+:64]);
          end
          mem_credit--;
          mem_sent++;
        end

        if (finish_req > 0) begin
          finish_req--;
          if (live) begin
            live = 1'b0;
            make_result(live_tag, finish_pass);
            for (int i = 0; i < RESULT_WORDS; i++) begin
              push(UP_RESULT, live_tag, result[i]);
            end
            push(UP_DONE, live_tag, 64'd0);
            outcome = OUT_DONE;
          end
        end

        vif.dn_ready <= ($urandom_range(0, 99) >= throttle_pct);
        if (up_q.size() > 0 && was_up) begin
          vif.up_valid <= 1'b1;
          vif.up_msg   <= up_q[0];
        end else begin
          vif.up_valid <= 1'b0;
        end
      end
    endtask
  endclass

  eng_model eng[NUM_PART];

  // ===========================================================================
  // Session bookkeeping
  // ===========================================================================

  typedef struct {
    lhs_desc_t        desc;
    lhs_cmd_t         cmd;
    logic [TAG_W-1:0] tag;
    int               sent_base;
    int               rec_base;
    int               mrec_base;
    int               kinds_base;
    int               seed_words;
    int               mask_beats;
    int               exp_words;
    int               rx_base;
    bit               memory;
    int               mcount;
    int               desc_reqs;
    int               desc_given;
    time              desc_last_time;
  } sess_info_t;

  sess_info_t        cur[NUM_PART];
  int                unverified_seen[NUM_PART];
  logic [TAG_W-1:0]  tag_ctr[NUM_PART];
  int                admits[NUM_PART];
  int                ends[NUM_PART];
  int                stream_starts[NUM_PART];
  int                stream_stops[NUM_PART];
  int                credits[NUM_PART];
  bit                granted[NUM_PART];
  int                rate_dones[NUM_PART];
  int                stalls[NUM_PART];
  logic [SEQ_W-1:0]  stall_epochs[NUM_PART];
  int                loads[NUM_PART];
  time               end_time[NUM_PART];
  lhs_record_t       rec_log[NUM_PART][$];
  lhs_record_t       mrec_log[NUM_PART][$];
  bit                rec_kinds[NUM_PART][$];
  logic [63:0]       word_mem[int unsigned];
  bit                word_err[int unsigned];
  logic [63:0]       mdesc[NUM_PART][$];
  int unsigned       next_addr = 32'h1000_0000;
  lhs_cmd_t          admit_q[$];
  rate_msg_t         rate_q[NUM_PART][$];
  logic [SEQ_W-1:0]  rate_seq[NUM_PART];
  time               rate_req_time[NUM_PART][int];
  bit                auto_grant = 1'b1;
  int                ev_bad_desc = 0;
  int                ev_axi_err = 0;
  int                ev_engine_reset = 0;
  int                ev_link_down = 0;
  int                ev_timeout = 0;
  int                ev_invalid = 0;

  function automatic logic [63:0] desc_word(lhs_desc_t desc, int index);
    return desc[64*index +: 64];
  endfunction

  function automatic lhs_desc_t good_desc(int max_patterns);
    lhs_desc_t desc;
    desc                  = '0;
    desc.w0.magic         = DESC_MAGIC;
    desc.w0.chain_len     = CHAIN_LEN_W'($urandom_range(1, MAX_CHAIN_LEN));
    desc.w0.pattern_count = PATTERN_W'($urandom_range(1, max_patterns));
    desc.w0.window_exp    = WINDOW_EXP_W'($urandom_range(0, 3));
    desc.w0.mask_mode     = mask_mode_e'($urandom_range(0, 2));
    desc.w0.mask_count    = (desc.w0.mask_mode == MASK_MEMORY) ? MASK_COUNT_W'($urandom_range(1, 4))
                                                              : MASK_COUNT_W'($urandom);
    desc.w0.reseed        = 1'($urandom);
    desc.w0.flush         = 1'($urandom);
    desc.w1.order         = capture_order_e'($urandom_range(0, 3));
    desc.w1.dead_after    = 3'($urandom);
    desc.w1.dead_before   = 3'($urandom);
    desc.prpg_seed        = {$urandom, $urandom} | 64'd1;
    desc.w3.weight_seed   = $urandom | 32'd1;
    desc.mask_seed        = {$urandom, $urandom} | 64'd1;
    desc.w5.seed_addr     = $urandom & ~32'd7;
    desc.w5.mask_addr     = $urandom & ~32'd7;
    desc.w6.expect_addr   = $urandom & ~32'd7;
    return desc;
  endfunction

  function automatic int seed_words_of(lhs_desc_t desc);
    if (!desc.w0.reseed) begin
      return 0;
    end
    return int'(desc.w0.pattern_count) * ((desc.w0.mask_mode == MASK_PRPG) ? 2 : 1);
  endfunction

  function automatic int mask_beats_of(lhs_desc_t desc);
    return (desc.w0.mask_mode == MASK_MEMORY) ? 4 * int'(desc.w0.mask_count) : 0;
  endfunction

  function automatic int exp_words_of(lhs_desc_t desc);
    int window;
    window = 1 << int'(desc.w0.window_exp);
    return (int'(desc.w0.pattern_count) + window - 1) / window;
  endfunction

  // Places a descriptor in memory and queues its command. A logic command
  // may carry any eight words in place of a logic descriptor. Without a
  // launch kind given, LOS or LOC is drawn, and LOC is kept for ORDER
  // HALF_FULL, which LOS refuses.
  function automatic void launch(int p, lhs_desc_t desc, toggle_mode_e mode, int target_div,
                                 bit desc_err = 1'b0, bit misalign = 1'b0, int launch_kind = -1);
    lhs_cmd_t cmd;
    int unsigned addr;
    if (launch_kind < 0) begin
      launch_kind = (desc.w1.order == CAPTURE_HALF_FULL) ? 0 : $urandom_range(0, 1);
    end
    addr      = next_addr;
    next_addr = next_addr + DESC_BYTES;
    for (int i = 0; i < DESC_WORDS; i++) begin
      word_mem[addr+8*i] = desc_word(desc, i);
      word_err[addr+8*i] = desc_err && (i == 2);
    end
    cmd            = '0;
    cmd.kind       = KIND_LOGIC;
    cmd.desc_addr  = misalign ? addr + 32 : addr;
    cmd.target_div = DIV_W'(target_div);
    cmd.mode       = mode;
    cmd.launch     = launch_e'(launch_kind);
    cmd.part       = PART_W'(p);
    cur[p].desc       = desc;
    cur[p].cmd        = cmd;
    cur[p].seed_words = seed_words_of(desc);
    cur[p].mask_beats = mask_beats_of(desc);
    cur[p].exp_words  = exp_words_of(desc);
    cur[p].memory     = 1'b0;
    cur[p].mcount     = 0;
    granted[p]        = 1'b0;
    admit_q.push_back(cmd);
  endfunction

  // ===========================================================================
  // Token manager stand-in
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      admit_i      <= 1'b0;
      admit_part_i <= '0;
      admit_cmd_i  <= '0;
      rate_req_i   <= '0;
      rate_msg_i   <= '0;
    end else begin
      admit_i    <= 1'b0;
      rate_req_i <= '0;

      if (admit_q.size() > 0 && !admit_i && row_idle_o[admit_q[0].part]) begin
        automatic int p = int'(admit_q[0].part);
        admit_i      <= 1'b1;
        admit_part_i <= admit_q[0].part;
        admit_cmd_i  <= admit_q[0];
        tag_ctr[p]     = tag_ctr[p] + 1'b1;
        cur[p].tag     = tag_ctr[p];
        cur[p].rx_base = eng[p].rx.size();
        cur[p].desc_reqs  = 0;
        cur[p].desc_given = 0;
        cur[p].sent_base  = eng[p].sent_log.size();
        cur[p].rec_base   = rec_log[p].size();
        cur[p].mrec_base  = mrec_log[p].size();
        cur[p].kinds_base = rec_kinds[p].size();
        granted[p]     = 1'b0;
        rate_seq[p]    = '0;
        admits[p]++;
        void'(admit_q.pop_front());
      end

      for (int p = 0; p < NUM_PART; p++) begin
        if (rate_req_i[p]) begin
          rate_req_time[p][int'(rate_msg_i[p].seq)] = $time;
        end
        if (iso_ready_o[p] && auto_grant) begin
          rate_msg_t grant;
          grant           = '0;
          grant.start     = 1'b1;
          grant.rate.div  = DIV_W'(DIV_MAX);
          grant.seq       = rate_seq[p];
          rate_seq[p]     = rate_seq[p] + 1'b1;
          rate_q[p].push_back(grant);
        end
        if (rate_q[p].size() > 0 && rate_ready_o[p] && !rate_req_i[p]) begin
          rate_req_i[p] <= 1'b1;
          rate_msg_i[p] <= rate_q[p][0];
          void'(rate_q[p].pop_front());
        end
        if (rate_done_o[p]) begin
          rate_dones[p]++;
          if (rate_done_msg_o[p].start && !rate_done_msg_o[p].no_effect) begin
            granted[p] = 1'b1;
          end
        end
        if (stall_o[p]) begin
          stalls[p]++;
          stall_epochs[p] = stall_epoch_o[p];
        end
        if (loaded_o[p]) begin
          loads[p]++;
        end
        if (end_o[p]) begin
          ends[p]++;
          end_time[p] = $time;
        end
      end

      if (events_o.bad_descriptor) ev_bad_desc++;
      if (events_o.axi_error) ev_axi_err++;
      if (events_o.engine_reset) ev_engine_reset++;
      if (events_o.link_down) ev_link_down++;
      if (events_o.quiesce_timeout) ev_timeout++;
      if (events_o.invalid_state) ev_invalid++;
    end
  end

  // ===========================================================================
  // Memory stand-in
  // ===========================================================================

  // One descriptor read as the session table asked for it: the next word's
  // address and index, the words left, whether its words wait for room, and
  // whether a word of it has failed
  typedef struct {
    int          part;
    int unsigned addr;
    int          index;
    int          left;
    bit          hold;
    bit          failed;
  } desc_job_t;

  desc_job_t desc_jobs[$];
  int        desc_ready_pct = 60;
  int        desc_give_pct = 75;
  bit        hold_reads[NUM_PART];
  bit        hold_data[NUM_PART];
  bit        hold_desc[NUM_PART];
  bit        st_active[NUM_PART];
  logic [TAG_W-1:0] st_tag[NUM_PART];
  int        st_mask[NUM_PART];
  int        st_seed[NUM_PART];
  int        st_exp[NUM_PART];
  int        data_seq = 0;
  time       data_time[int];
  dn_kind_e  pres_kind;
  int        read_err_q[$];
  int        room_gaps = 0;

  // A descriptor request against the session it belongs to: a logic
  // descriptor and the first read of a memory descriptor are eight words at
  // the command's address, and the rest of a memory descriptor of more than
  // two memories is 2 x COUNT - 4 words from word 8 on, asked for once.
  function automatic void check_desc_req(int p);
    int unsigned base = cur[p].cmd.desc_addr;
    cur[p].desc_reqs++;
    if (!cur[p].memory) begin
      check(desc_req_addr_o == base && desc_req_len_o == DESC_IDX_W'(DESC_WORDS)
            && desc_req_first_o == '0 && !desc_req_hold_o,
            $sformatf("partition %0d: logic descriptor request %h len %0d first %0d hold %0d", p,
                      desc_req_addr_o, desc_req_len_o, desc_req_first_o, desc_req_hold_o));
      check(cur[p].desc_reqs == 1, $sformatf("partition %0d: second logic descriptor request", p));
    end else if (cur[p].desc_reqs == 1) begin
      check(desc_req_addr_o == base && desc_req_len_o == DESC_IDX_W'(DESC_WORDS)
            && desc_req_first_o == '0 && desc_req_hold_o,
            $sformatf("partition %0d: first memory descriptor request %h len %0d first %0d hold %0d",
                      p, desc_req_addr_o, desc_req_len_o, desc_req_first_o, desc_req_hold_o));
    end else begin
      check(cur[p].desc_reqs == 2 && cur[p].mcount > 2,
            $sformatf("partition %0d: request %0d for a descriptor of %0d memories", p,
                      cur[p].desc_reqs, cur[p].mcount));
      check(cur[p].desc_given >= 1, $sformatf("partition %0d: rest requested before word 0", p));
      check(desc_req_addr_o == base + 64 && int'(desc_req_len_o) == 2 * cur[p].mcount - 4
            && desc_req_first_o == DESC_IDX_W'(DESC_WORDS) && desc_req_hold_o,
            $sformatf("partition %0d: rest of the descriptor %h len %0d first %0d hold %0d", p,
                      desc_req_addr_o, desc_req_len_o, desc_req_first_o, desc_req_hold_o));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready_i <= 1'b0;
      desc_valid_i     <= 1'b0;
      data_valid_i     <= 1'b0;
      read_err_i       <= 1'b0;
      read_err_part_i  <= '0;
      desc_part_i      <= '0;
      desc_word_i      <= '0;
      desc_index_i     <= '0;
      desc_err_i       <= 1'b0;
      data_part_i      <= '0;
      data_msg_i       <= '0;
      mask_done_i      <= '1;
      reads_idle_i     <= '1;
      desc_jobs.delete();
      for (int p = 0; p < NUM_PART; p++) begin
        st_active[p] = 1'b0;
      end
    end else begin
      read_err_i <= (read_err_q.size() > 0);
      if (read_err_q.size() > 0) begin
        read_err_part_i <= PART_W'(read_err_q.pop_front());
      end

      // Descriptor requests
      if (desc_req_o && desc_req_ready_i) begin
        desc_job_t job;
        job.part   = int'(desc_req_part_o);
        job.addr   = desc_req_addr_o;
        job.index  = int'(desc_req_first_o);
        job.left   = int'(desc_req_len_o);
        job.hold   = desc_req_hold_o;
        job.failed = 1'b0;
        check_desc_req(job.part);
        check(word_mem.exists(desc_req_addr_o), "descriptor request to an unknown address");
        desc_jobs.push_back(job);
      end
      desc_req_ready_i <= ($urandom_range(0, 99) < desc_ready_pct);

      // Descriptor words, each read in order behind the older reads of its
      // partition. A held word is given only after a cycle with room.
      desc_valid_i <= 1'b0;
      if (desc_jobs.size() > 0 && $urandom_range(0, 99) < desc_give_pct) begin
        automatic int cand[$];
        automatic bit seen[NUM_PART];
        foreach (desc_jobs[j]) begin
          automatic int jp = desc_jobs[j].part;
          if (!seen[jp] && cand.size() < 4 && !(hold_desc[jp] && desc_jobs[j].index >= DESC_WORDS)
              && (!desc_jobs[j].hold || desc_room_o[jp])) begin
            cand.push_back(j);
          end
          seen[jp] = 1'b1;
        end
        if (cand.size() > 0) begin
          automatic int pick = cand[$urandom_range(0, cand.size() - 1)];
          automatic desc_job_t job = desc_jobs[pick];
          automatic bit err = job.failed || (word_err.exists(job.addr) && word_err[job.addr]);
          desc_valid_i <= 1'b1;
          desc_part_i  <= PART_W'(job.part);
          desc_index_i <= DESC_IDX_W'(job.index);
          desc_word_i  <= err ? 64'd0 : (word_mem.exists(job.addr) ? word_mem[job.addr] : 64'hDEAD_0000_0000_BEEF);
          desc_err_i   <= err;
          cur[job.part].desc_given++;
          cur[job.part].desc_last_time = $time;
          job.failed = err;
          job.addr   = job.addr + 8;
          job.index++;
          job.left--;
          if (job.left == 0) begin
            desc_jobs.delete(pick);
          end else begin
            desc_jobs[pick] = job;
          end
        end
      end
      for (int p = 0; p < NUM_PART; p++) begin
        if (!desc_room_o[p]) room_gaps++;
      end

      // Stream start and stop
      if (stream_start_o) begin
        automatic int p = int'(stream_part_o);
        stream_starts[p]++;
        check(stream_tag_o == cur[p].tag, $sformatf("stream tag of partition %0d", p));
        check(int'(stream_seed_words_o) == cur[p].seed_words,
              $sformatf("seed words %0d, expected %0d", stream_seed_words_o, cur[p].seed_words));
        check(int'(stream_mask_beats_o) == cur[p].mask_beats,
              $sformatf("mask beats %0d, expected %0d", stream_mask_beats_o, cur[p].mask_beats));
        check(int'(stream_exp_words_o) == cur[p].exp_words,
              $sformatf("expected words %0d, expected %0d", stream_exp_words_o, cur[p].exp_words));
        check(stream_seed_addr_o == cur[p].desc.w5.seed_addr, "seed address");
        check(stream_mask_addr_o == cur[p].desc.w5.mask_addr, "mask address");
        check(stream_exp_addr_o == cur[p].desc.w6.expect_addr, "expected address");
        st_active[p] = 1'b1;
        st_tag[p]    = stream_tag_o;
        st_mask[p]   = int'(stream_mask_beats_o);
        st_seed[p]   = int'(stream_seed_words_o);
        st_exp[p]    = int'(stream_exp_words_o);
      end
      if (stream_stop_o) begin
        stream_stops[stream_stop_part_o]++;
        st_active[stream_stop_part_o] = 1'b0;
      end

      // Data words
      if (data_valid_i && data_room_o[data_part_i]) begin
        automatic int p = int'(data_part_i);
        data_time[int'(data_msg_i.payload[63:32])] = $time;
        unique case (pres_kind)
          DN_MASK: st_mask[p]--;
          DN_SEED: st_seed[p]--;
          default: st_exp[p]--;
        endcase
        data_valid_i <= 1'b0;
      end else if (data_valid_i && !st_active[data_part_i]) begin
        data_valid_i <= 1'b0;
      end else if (!data_valid_i) begin
        automatic int cand[$];
        for (int p = 0; p < NUM_PART; p++) begin
          if (st_active[p] && !hold_data[p] && (st_mask[p] + st_seed[p] + st_exp[p]) > 0) begin
            cand.push_back(p);
          end
        end
        if (cand.size() > 0) begin
          automatic int p = cand[$urandom_range(0, cand.size() - 1)];
          automatic lhs_msg_t msg;
          if (st_mask[p] > 0) begin
            pres_kind = DN_MASK;
          end else if (st_seed[p] > 0 && (st_exp[p] == 0 || $urandom_range(0, 1) == 0)) begin
            pres_kind = DN_SEED;
          end else begin
            pres_kind = DN_EXPECTED;
          end
          msg.kind     = 4'(pres_kind);
          msg.tag      = st_tag[p];
          msg.payload  = {32'(data_seq), 32'(p)};
          data_seq++;
          data_valid_i <= 1'b1;
          data_part_i  <= PART_W'(p);
          data_msg_i   <= msg;
        end
      end

      for (int p = 0; p < NUM_PART; p++) begin
        automatic bit busy = 1'b0;
        foreach (desc_jobs[j]) begin
          if (desc_jobs[j].part == p) busy = 1'b1;
        end
        mask_done_i[p]  <= !(st_active[p] && st_mask[p] > 0);
        reads_idle_i[p] <= !busy && !hold_reads[p]
                        && !(st_active[p] && (st_mask[p] + st_seed[p] + st_exp[p]) > 0);
      end

      if (seed_credit_o || exp_credit_o) begin
        credits[credit_part_o] += int'(credit_count_o);
      end
    end
  end

  // ===========================================================================
  // Register stand-in
  // ===========================================================================

  int abort_q[$];
  int release_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      sw_abort_i        <= 1'b0;
      sw_abort_part_i   <= '0;
      sw_release_i      <= 1'b0;
      sw_release_part_i <= '0;
    end else begin
      sw_abort_i   <= (abort_q.size() > 0);
      sw_release_i <= (release_q.size() > 0);
      if (abort_q.size() > 0) begin
        sw_abort_part_i <= PART_W'(abort_q.pop_front());
      end
      if (release_q.size() > 0) begin
        sw_release_part_i <= PART_W'(release_q.pop_front());
      end
    end
  end

  // ===========================================================================
  // Log stand-in
  // ===========================================================================

  int rec_ready_pct = 70;
  bit rec_block     = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ready_i <= 1'b0;
    end else begin
      if (rec_valid_o && rec_ready_i) begin
        if (rec_memory_o) begin
          mrec_log[rec_o.part].push_back(rec_o);
        end else begin
          rec_log[rec_o.part].push_back(rec_o);
        end
        rec_kinds[rec_o.part].push_back(rec_memory_o);
      end
      rec_ready_i <= !rec_block && ($urandom_range(0, 99) < rec_ready_pct);
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_until_granted(int p);
    int guard = 0;
    while (!granted[p] && guard < 4000) begin
      @(posedge clk);
      guard++;
    end
    check(granted[p], $sformatf("partition %0d never got its start grant confirmed", p));
  endtask

  task automatic wait_record(int p, int count);
    int guard = 0;
    while (rec_log[p].size() < count && guard < 6000) begin
      @(posedge clk);
      guard++;
    end
    check(rec_log[p].size() >= count, $sformatf("no record for partition %0d", p));
  endtask

  task automatic wait_idle(int p);
    int guard = 0;
    while (!row_idle_o[p] && guard < 6000) begin
      @(posedge clk);
      guard++;
    end
    check(row_idle_o[p], $sformatf("partition %0d never returned to IDLE: %p reads_idle %0d",
                                   p, part_status_o[p], reads_idle_i[p]));
  endtask

  task automatic wait_data_done(int p);
    int guard = 0;
    while (st_active[p] && (st_mask[p] + st_seed[p] + st_exp[p]) > 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    cycles(40);
  endtask

  // Each returns once the unit under test has sampled its request
  task automatic pulse_abort(int p);
    abort_q.push_back(p);
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic pulse_release(int p);
    release_q.push_back(p);
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic pulse_read_err(int p);
    read_err_q.push_back(p);
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic release_held(int p);
    int guard = 0;
    pulse_release(p);
    while (part_status_o[p].held && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    check(!part_status_o[p].held, $sformatf("partition %0d still held after release", p));
  endtask

  // Messages the engine received for the current session of p
  function automatic int count_rx(int p, dn_kind_e kind);
    int n = 0;
    for (int i = cur[p].rx_base; i < eng[p].rx.size(); i++) begin
      if (eng[p].rx[i].kind == 4'(kind) && eng[p].rx[i].tag == cur[p].tag) n++;
    end
    return n;
  endfunction

  // START payload: MODE 1:0, TARGET_DIV 6:2, KIND 7, LAUNCH 8, and LAUNCH 0
  // for a memory session
  function automatic logic [63:0] start_payload_of(lhs_cmd_t cmd);
    logic [63:0] payload;
    payload      = '0;
    payload[1:0] = cmd.mode;
    payload[6:2] = cmd.target_div;
    payload[7]   = (cmd.kind == KIND_MEMORY);
    payload[8]   = (cmd.kind == KIND_LOGIC) && (cmd.launch == LAUNCH_LOS);
    return payload;
  endfunction

  // CONFIG words in order with the descriptor's words, every MASK beat ahead
  // of START, and START's payload from the command
  function automatic void check_start_order(int p);
    int cfg = 0;
    int mask = 0;
    bit started = 1'b0;
    for (int i = cur[p].rx_base; i < eng[p].rx.size(); i++) begin
      lhs_msg_t msg = eng[p].rx[i];
      if (msg.tag != cur[p].tag) continue;
      unique case (dn_kind_e'(msg.kind))
        DN_CONFIG: begin
          check(!started && cfg < CONFIG_WORDS, $sformatf("partition %0d: CONFIG out of place", p));
          check(msg.payload == desc_word(cur[p].desc, cfg),
                $sformatf("partition %0d: CONFIG word %0d", p, cfg));
          cfg++;
        end
        DN_MASK: begin
          check(cfg == CONFIG_WORDS, $sformatf("partition %0d: MASK before CONFIG", p));
          if (!started) mask++;
        end
        DN_SEED, DN_EXPECTED: begin
          check(cfg == CONFIG_WORDS, $sformatf("partition %0d: data before CONFIG", p));
        end
        DN_START: begin
          check(!started, $sformatf("partition %0d: second START", p));
          check(cfg == CONFIG_WORDS, $sformatf("partition %0d: START after %0d CONFIG words", p, cfg));
          check(mask == cur[p].mask_beats,
                $sformatf("partition %0d: START after %0d of %0d MASK beats", p, mask, cur[p].mask_beats));
          check(msg.payload == start_payload_of(cur[p].cmd),
                $sformatf("partition %0d: START payload %h, expected %h", p, msg.payload,
                          start_payload_of(cur[p].cmd)));
          started = 1'b1;
        end
        DN_SET_RATE: begin
          check(started, $sformatf("partition %0d: SET_RATE reached the engine before START", p));
        end
        default: begin
        end
      endcase
    end
    check(started, $sformatf("partition %0d: no START", p));
  endfunction

  function automatic lhs_record_t expected_done_record(int p);
    lhs_record_t rec;
    for (int i = 0; i < RESULT_WORDS; i++) begin
      rec[64*i +: 64] = eng[p].result[i];
    end
    rec.tag    = cur[p].tag;
    rec.part   = PART_W'(p);
    rec[19]    = cur[p].cmd.launch;
    return rec;
  endfunction

  function automatic lhs_record_t expected_end_record(int p, status_e status);
    lhs_record_t rec;
    rec        = '0;
    rec.status = status;
    rec.tag    = cur[p].tag;
    rec.part   = PART_W'(p);
    rec[19]    = cur[p].cmd.launch;
    return rec;
  endfunction

  // Runs one session that completes, with every check of the normal flow
  task automatic run_normal(int p, lhs_desc_t desc, bit pass, int launch_kind = -1);
    int recs = rec_log[p].size();
    int e    = ends[p];
    int stops;
    toggle_mode_e mode = toggle_mode_e'($urandom_range(0, 3));
    launch(p, desc, mode, $urandom_range(DIV_MIN, DIV_MAX), 1'b0, 1'b0, launch_kind);
    wait_until_granted(p);
    wait_data_done(p);
    stops = stream_stops[p];
    eng[p].finish_pass = pass;
    eng[p].finish_req  = 1;
    wait_record(p, recs + 1);
    if (rec_log[p].size() > recs) begin
      check(rec_log[p][recs] == expected_done_record(p),
            $sformatf("partition %0d: record %p, expected %p", p, rec_log[p][recs],
                      expected_done_record(p)));
    end
    check_start_order(p);
    check(count_rx(p, DN_SEED) == cur[p].seed_words, $sformatf("partition %0d: %0d seed words of %0d",
                                                               p, count_rx(p, DN_SEED), cur[p].seed_words));
    check(count_rx(p, DN_EXPECTED) == cur[p].exp_words,
          $sformatf("partition %0d: %0d expected words of %0d", p, count_rx(p, DN_EXPECTED),
                    cur[p].exp_words));
    wait_idle(p);
    check(ends[p] == e + 1, $sformatf("partition %0d: end_o pulsed %0d times", p, ends[p] - e));
    check(stream_stops[p] == stops + 1, $sformatf("partition %0d: stream stop count", p));
    check(part_status_o[p].tag == cur[p].tag, $sformatf("partition %0d: readback tag", p));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_basic();
    int parts[6] = '{0, 3, 7, 12, 19, 23};
    fork
      begin
        foreach (parts[i]) begin
          automatic int p = parts[i];
          fork
            begin
              for (int s = 0; s < 3; s++) begin
                automatic logic [TAG_W-1:0] prior = tag_ctr[p];
                run_normal(p, good_desc(24), 1'($urandom));
                check(cur[p].tag == prior + 1'b1, $sformatf("partition %0d: tag did not advance", p));
              end
            end
          join_none
        end
        wait fork;
      end
    join
    foreach (parts[i]) begin
      automatic int p = parts[i];
      automatic int words = 0;
      for (int k = 0; k < eng[p].rx.size(); k++) begin
        if (eng[p].rx[k].kind inside {4'(DN_SEED), 4'(DN_EXPECTED)}) words++;
      end
      check(credits[p] == words, $sformatf("partition %0d: %0d credits forwarded for %0d words",
                                           p, credits[p], words));
    end
  endtask

  // A SET_RATE must never be passed by a data word offered after it
  task automatic test_ctrl_prio();
    int p = 9;
    lhs_desc_t desc;
    int checked = 0;
    desc = good_desc(4);
    desc.w0.reseed        = 1'b1;
    desc.w0.mask_mode     = MASK_MEMORY;
    desc.w0.mask_count    = 7'd16;
    desc.w0.pattern_count = 21'd300;
    desc.w0.window_exp    = 5'd0;
    eng[p].throttle_pct = 60;
    launch(p, desc, TOGGLE_PLAIN, 4);
    wait_until_granted(p);
    for (int r = 0; r < 40; r++) begin
      rate_msg_t msg;
      cycles($urandom_range(3, 30));
      msg          = '0;
      msg.seq      = rate_seq[p];
      rate_seq[p]  = rate_seq[p] + 1'b1;
      msg.rate.div = DIV_W'($urandom_range(DIV_MIN, DIV_MAX));
      rate_q[p].push_back(msg);
    end
    wait_data_done(p);
    eng[p].throttle_pct = 0;
    cycles(100);
    for (int i = cur[p].rx_base; i < eng[p].rx.size(); i++) begin
      if (eng[p].rx[i].kind == 4'(DN_SET_RATE)) begin
        automatic rate_msg_t msg = rate_msg_t'(eng[p].rx[i].payload);
        automatic time asked = rate_req_time[p][int'(msg.seq)];
        for (int j = cur[p].rx_base; j < i; j++) begin
          if (eng[p].rx[j].kind inside {4'(DN_MASK), 4'(DN_SEED), 4'(DN_EXPECTED)}) begin
            automatic time taken = data_time[int'(eng[p].rx[j].payload[63:32])];
            check(taken <= asked, $sformatf("data word taken at %0t went ahead of SET_RATE asked at %0t",
                                            taken, asked));
          end
        end
        checked++;
      end
    end
    check(checked >= 40, $sformatf("only %0d SET_RATE messages reached the engine", checked));
    check(count_rx(p, DN_SEED) == cur[p].seed_words && count_rx(p, DN_EXPECTED) == cur[p].exp_words
          && count_rx(p, DN_MASK) == cur[p].mask_beats, "data words lost under control traffic");
    eng[p].finish_pass = 1'b1;
    eng[p].finish_req  = 1;
    wait_record(p, 1);
    check(rec_log[p].size() == 1 && rec_log[p][0] == expected_done_record(p), "control test record");
    check(rate_dones[p] == 41, $sformatf("%0d confirmations for 41 SET_RATE", rate_dones[p]));
    check_start_order(p);
  endtask

  // Confirmations and results with another session's tag are dropped, while
  // ABORTED and ISO_STATUS update the held state whatever their tag
  task automatic test_tags();
    int p = 4;
    int dones;
    logic [TAG_W-1:0] old_tag;
    run_normal(p, good_desc(8), 1'b1);
    old_tag = cur[p].tag;
    launch(p, good_desc(8), TOGGLE_HALF, 8);
    wait_until_granted(p);
    check(cur[p].tag == old_tag + 1'b1, "second session tag");
    dones = rate_dones[p];
    begin
      rate_msg_t stale;
      iso_msg_t  iso;
      stale = '0;
      stale.rate.div = 5'd4;
      eng[p].push(UP_RATE_DONE, old_tag, 64'(stale));
      eng[p].push(UP_STALL, old_tag, 64'd3);
      eng[p].push(UP_RESULT, old_tag, 64'd1);
      eng[p].push(UP_DONE, old_tag, 64'd0);
      eng[p].push(UP_ABORTED, old_tag, {59'd0, 1'b0, 4'(STATUS_QUIESCE_TIMEOUT)});
      cycles(40);
      check(rate_dones[p] == dones, "stale RATE_DONE was forwarded");
      check(active_o[p], "stale DONE or ABORTED ended the session");
      check(part_status_o[p].held, "stale ABORTED did not set the held state");
      iso      = '0;
      iso.state = ISO_READY;
      iso.held  = 1'b0;
      eng[p].push(UP_ISO_STATUS, old_tag, 64'(iso));
      cycles(40);
      check(!part_status_o[p].held, "stale ISO_STATUS did not clear the held state");
    end
    wait_data_done(p);
    eng[p].finish_pass = 1'b0;
    eng[p].finish_req  = 1;
    wait_record(p, 2);
    check(rec_log[p][1] == expected_done_record(p), "record after stale messages");
    check(rec_log[p][1].tag == old_tag + 1'b1, "record tag");
    wait_idle(p);
  endtask

  // Software abort against DONE at every cycle offset
  task automatic test_abort_race();
    int p = 5;
    int seen_done = 0;
    int seen_abort = 0;
    for (int offset = -8; offset <= 8; offset++) begin
      automatic int recs = rec_log[p].size();
      automatic int e = ends[p];
      automatic int aborts = eng[p].aborts_seen;
      automatic time abort_at;
      lhs_desc_t desc = good_desc(6);
      desc.w0.reseed    = 1'b0;
      desc.w0.mask_mode = MASK_NONE;
      launch(p, desc, TOGGLE_PLAIN, 16);
      wait_until_granted(p);
      wait_data_done(p);
      eng[p].finish_pass = 1'b1;
      if (offset < 0) begin
        pulse_abort(p);
        abort_at = $time;
        cycles(-offset - 1);
        eng[p].finish_req = 1;
      end else begin
        eng[p].finish_req = 1;
        cycles(offset);
        abort_at = $time;
        pulse_abort(p);
      end
      wait_record(p, recs + 1);
      cycles(60);
      check(rec_log[p].size() == recs + 1, $sformatf("offset %0d: %0d records", offset,
                                                      rec_log[p].size() - recs));
      check(ends[p] == e + 1, $sformatf("offset %0d: end_o pulsed %0d times", offset, ends[p] - e));
      if (eng[p].outcome == OUT_DONE) begin
        seen_done++;
        check(rec_log[p][recs] == expected_done_record(p),
              $sformatf("offset %0d: engine finished but record is %p", offset, rec_log[p][recs]));
        check(!part_status_o[p].held, $sformatf("offset %0d: finished partition held", offset));
        if (end_time[p] < abort_at) begin
          check(eng[p].aborts_seen == aborts,
                $sformatf("offset %0d: ABORT sent after the session ended", offset));
        end
      end else begin
        seen_abort++;
        check(eng[p].outcome == OUT_ABORTED, $sformatf("offset %0d: engine outcome %0d", offset,
                                                       eng[p].outcome));
        check(rec_log[p][recs] == expected_end_record(p, STATUS_SOFTWARE_ABORT),
              $sformatf("offset %0d: record %p", offset, rec_log[p][recs]));
        check(part_status_o[p].held, $sformatf("offset %0d: aborted partition not held", offset));
        release_held(p);
      end
      wait_idle(p);
    end
    check(seen_done > 0 && seen_abort > 0,
          $sformatf("offsets gave %0d finished and %0d aborted sessions", seen_done, seen_abort));
  endtask

  // The record waits for the log, and the row for its last read
  task automatic test_record_hold();
    int p = 11;
    lhs_record_t first;
    launch(p, good_desc(8), TOGGLE_EIGHT, 5);
    wait_until_granted(p);
    wait_data_done(p);
    rec_block     = 1'b1;
    hold_reads[p] = 1'b1;
    eng[p].finish_pass = 1'b1;
    eng[p].finish_req  = 1;
    cycles(30);
    check(rec_valid_o, "record not offered");
    first = rec_o;
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      check(rec_valid_o && rec_o == first, "offered record changed before it was accepted");
      check(part_status_o[p].row == ROW_RECORD, "row left RECORD before its record was accepted");
      check(!row_idle_o[p], "row idle before its record was accepted");
    end
    rec_block = 1'b0;
    wait_record(p, 1);
    check(rec_log[p][0] == expected_done_record(p), "held record content");
    for (int i = 0; i < 100; i++) begin
      @(posedge clk);
      check(part_status_o[p].row == ROW_RECORD, "row left RECORD with a read outstanding");
    end
    hold_reads[p] = 1'b0;
    cycles(6);
    check(part_status_o[p].row == ROW_IDLE && row_idle_o[p], "row not IDLE once reads were idle");
  endtask

  // Engine reset in mid-session, in ADMITTED, and a central reset
  task automatic test_link_down();
    int p = 14;
    int q = 15;
    int lost_before;
    launch(p, good_desc(20), TOGGLE_PLAIN, 6);
    wait_until_granted(p);
    cycles(10);
    lost_before = ev_engine_reset;
    eng_rst_n[p] = 1'b0;
    cycles(4);
    eng_rst_n[p] = 1'b1;
    wait_record(p, 1);
    check(rec_log[p][0] == expected_end_record(p, STATUS_ENGINE_RESET), "engine reset record");
    check(ends[p] == 1, "end_o after engine reset");
    check(ev_engine_reset == lost_before + 1, "engine reset event");
    check(ev_link_down >= 1, "link down event");
    check(eng[p].outcome == OUT_LOST, "engine model did not see the reset while live");
    cycles(200);
    check(part_status_o[p].link_up, "link did not come back");
    check(part_status_o[p].held, "held state not reported after the engine reset");
    check(!row_idle_o[p], "held partition offered as idle");
    release_held(p);
    wait_idle(p);

    // Reset while the descriptor is being fetched
    desc_ready_pct = 0;
    launch(q, good_desc(4), TOGGLE_PLAIN, 6);
    cycles(30);
    check(part_status_o[q].row == ROW_ADMITTED, "session not held in ADMITTED");
    eng_rst_n[q] = 1'b0;
    cycles(4);
    eng_rst_n[q] = 1'b1;
    desc_ready_pct = 60;
    wait_record(q, 1);
    check(rec_log[q][0] == expected_end_record(q, STATUS_ENGINE_RESET), "record for reset in ADMITTED");
    check(eng[q].starts == 0, "START sent to an engine that was reset before its descriptor");
    cycles(200);
    check(!part_status_o[q].held, "idle partition held after its engine reset");
    wait_idle(q);

    // Central reset with one live session and idle partitions
    launch(p, good_desc(20), TOGGLE_PLAIN, 6);
    wait_until_granted(p);
    cycles(5);
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    @(posedge clk);
    check(row_idle_o == '0, "rows idle in the first cycle after the central reset");
    check(active_o == '0, "rows active after the central reset");
    pulse_release(q);
    cycles(300);
    check(eng[p].outcome == OUT_LOST, "engine did not abort on the central reset");
    check(part_status_o[p].held, "live partition not reported held after the central reset");
    check(!part_status_o[q].held && row_idle_o[q], "idle partition disturbed by the central reset");
    check(eng[q].rx.size() == 0 || eng[q].rx[$].kind != 4'(DN_RELEASE),
          "release in the first cycle after reset reached the engine");
    for (int k = 0; k < NUM_PART; k++) begin
      tag_ctr[k] = '0;
    end
    release_held(p);
    run_normal(p, good_desc(6), 1'b1);
  endtask

  // Every descriptor rule, and boundary values that must pass
  task automatic test_bad_desc();
    int p = 17;
    for (int v = 0; v < 23; v++) begin
      automatic lhs_desc_t desc = good_desc(8);
      automatic toggle_mode_e mode = TOGGLE_PLAIN;
      automatic int launch_kind = -1;
      automatic bit err = 1'b0;
      automatic bit misalign = 1'b0;
      automatic status_e want = STATUS_BAD_DESCRIPTOR;
      automatic int recs = rec_log[p].size();
      automatic int starts = stream_starts[p];
      automatic int bad = ev_bad_desc;
      unique case (v)
        0:  desc.w0.magic = 16'h4C43;
        1:  desc.w0.chain_len = '0;
        2:  desc.w0.chain_len = 11'd1025;
        3:  desc.w0.pattern_count = '0;
        4:  desc.w0.pattern_count = 21'((1 << 20) + 1);
        5:  desc.w0.window_exp = 5'd21;
        6:  desc.w0.mask_mode = mask_mode_e'(2'd3);
        7:  begin desc.w0.mask_mode = MASK_MEMORY; desc.w0.mask_count = '0; end
        8:  begin desc.w0.mask_mode = MASK_MEMORY; desc.w0.mask_count = 7'd65; end
        9:  desc.prpg_seed = '0;
        10: begin mode = TOGGLE_QUART; desc.w3.weight_seed = '0; end
        11: begin desc.w0.mask_mode = MASK_PRPG; desc.mask_seed = '0; end
        12: begin desc.w0.reseed = 1'b1; desc.w5.seed_addr[2] = 1'b1; end
        13: begin desc.w0.mask_mode = MASK_MEMORY; desc.w0.mask_count = 7'd1;
                  desc.w5.mask_addr[0] = 1'b1; end
        14: desc.w6.expect_addr[1] = 1'b1;
        15: desc.w1.reserved[40] = 1'b1;
        16: desc.w3.reserved[0] = 1'b1;
        17: desc.w6.reserved[31] = 1'b1;
        18: desc.reserved7[5] = 1'b1;
        19: misalign = 1'b1;
        20: begin err = 1'b1; want = STATUS_AXI_ERROR; end
        22: begin launch_kind = 1; desc.w1.order = CAPTURE_HALF_FULL; end
        default: begin
          // Zero seeds that the modes do not use, and the largest counts
          desc.w3.weight_seed   = '0;
          desc.w0.mask_mode     = MASK_NONE;
          desc.mask_seed        = '0;
          desc.w0.mask_count    = 7'd127;
          desc.w0.chain_len     = 11'd1024;
          desc.w0.pattern_count = 21'(1 << 20);
          desc.w0.window_exp    = 5'd20;
          desc.w0.reseed        = 1'b0;
          desc.w5.seed_addr     = 32'h3;
          desc.w5.mask_addr     = 32'h5;
        end
      endcase
      launch(p, desc, mode, 8, err, misalign, launch_kind);
      if (v == 21) begin
        wait_until_granted(p);
        check(stream_starts[p] == starts + 1, "boundary descriptor did not start its streams");
        pulse_abort(p);
        wait_record(p, recs + 1);
        check(rec_log[p][recs] == expected_end_record(p, STATUS_SOFTWARE_ABORT), "boundary abort record");
        release_held(p);
      end else begin
        wait_record(p, recs + 1);
        check(rec_log[p][recs] == expected_end_record(p, want),
              $sformatf("variant %0d: record %p", v, rec_log[p][recs]));
        check(stream_starts[p] == starts, $sformatf("variant %0d: streams started", v));
        check(count_rx(p, DN_CONFIG) == 0 && count_rx(p, DN_START) == 0,
              $sformatf("variant %0d: the engine was touched", v));
        if (want == STATUS_BAD_DESCRIPTOR) begin
          check(ev_bad_desc == bad + 1, $sformatf("variant %0d: bad descriptor event", v));
        end
      end
      wait_idle(p);
    end

    // Stream lengths for mixed modes, each session aborted before its data
    for (int v = 0; v < 12; v++) begin
      automatic lhs_desc_t desc = good_desc(1 << 20);
      automatic int recs = rec_log[p].size();
      automatic int starts = stream_starts[p];
      automatic int engine_starts = eng[p].starts;
      desc.w0.window_exp = 5'($urandom_range(0, 20));
      hold_data[p] = 1'b1;
      launch(p, desc, toggle_mode_e'($urandom_range(0, 3)), 8);
      `SESS_WAIT(stream_starts[p] > starts, "streams did not start")
      cycles(20);
      pulse_abort(p);
      wait_record(p, recs + 1);
      check(rec_log[p][recs] == expected_end_record(p, STATUS_SOFTWARE_ABORT), "abort record");
      if (desc.w0.mask_mode == MASK_MEMORY) begin
        check(eng[p].starts == engine_starts, "START sent before the MASK beats");
        check(!part_status_o[p].held, "partition held after an abort before START");
      end else if (part_status_o[p].held) begin
        release_held(p);
      end
      hold_data[p] = 1'b0;
      wait_idle(p);
    end
  endtask

  // Every ORDER under both launch kinds on two partitions at once. LOS with
  // HALF_FULL ends as BAD_DESCRIPTOR before the partition is touched, and
  // every other pair runs, with LAUNCH in START and in the record.
  task automatic test_launch_order();
    int parts[2] = '{4, 15};
    int refused[2] = '{0, 0};
    fork
      begin
        foreach (parts[i]) begin
          automatic int p = parts[i];
          automatic int q = i;
          fork
            for (int k = 0; k < 24; k++) begin
              automatic lhs_desc_t desc = good_desc(12);
              automatic int launch_kind = (k / 4) % 2;
              automatic int recs = rec_log[p].size();
              automatic int starts = stream_starts[p];
              automatic int engine_starts = eng[p].starts;
              desc.w1.order = capture_order_e'(k % 4);
              if (launch_kind == 1 && desc.w1.order == CAPTURE_HALF_FULL) begin
                launch(p, desc, toggle_mode_e'($urandom_range(0, 3)), 6, 1'b0, 1'b0, launch_kind);
                wait_record(p, recs + 1);
                check(rec_log[p][recs] == expected_end_record(p, STATUS_BAD_DESCRIPTOR),
                      $sformatf("partition %0d: LOS HALF_FULL record %p", p, rec_log[p][recs]));
                check(rec_log[p][recs][19] == 1'b1,
                      $sformatf("partition %0d: LAUNCH of a refused LOS record", p));
                check(stream_starts[p] == starts && eng[p].starts == engine_starts,
                      $sformatf("partition %0d: LOS HALF_FULL started streams or the engine", p));
                check(count_rx(p, DN_CONFIG) == 0 && count_rx(p, DN_START) == 0,
                      $sformatf("partition %0d: LOS HALF_FULL reached the engine", p));
                check(!part_status_o[p].held, $sformatf("partition %0d: held after LOS HALF_FULL", p));
                refused[q]++;
                wait_idle(p);
              end else begin
                run_normal(p, desc, 1'($urandom), launch_kind);
                check(rec_log[p][recs][19] == 1'(launch_kind),
                      $sformatf("partition %0d: record LAUNCH %0d, command %0d", p,
                                rec_log[p][recs][19], launch_kind));
              end
            end
          join_none
        end
        wait fork;
      end
    join
    check(refused[0] == 3 && refused[1] == 3,
          $sformatf("LOS HALF_FULL refused %0d and %0d times, expected 3 each", refused[0], refused[1]));
  endtask

  // A pause granted before START is confirmed centrally and holds START back
  task automatic test_pause_start();
    int p = 20;
    rate_msg_t msg;
    lhs_desc_t desc = good_desc(8);
    desc.w0.mask_mode  = MASK_MEMORY;
    desc.w0.mask_count = 7'd3;
    hold_data[p]   = 1'b1;
    desc_ready_pct = 0;
    launch(p, desc, TOGGLE_PLAIN, 7);
    `SESS_WAIT(part_status_o[p].row == ROW_ADMITTED, "row never reached ADMITTED")
    cycles(10);
    msg            = '0;
    msg.rate.pause = 1'b1;
    msg.seq        = 8'd0;
    msg.epoch      = 8'd2;
    rate_seq[p]    = 8'd1;
    rate_q[p].push_back(msg);
    cycles(10);
    check(rate_dones[p] == 1, "pause during the descriptor read not confirmed");
    check(part_status_o[p].paused, "row not paused");
    desc_ready_pct = 60;
    `SESS_WAIT(part_status_o[p].row == ROW_STARTING, "row never reached STARTING")
    hold_data[p] = 1'b0;
    cycles(300);
    check(eng[p].starts == 0, "START sent while paused");
    check(count_rx(p, DN_SET_RATE) == 0, "SET_RATE before START reached the engine");
    check(count_rx(p, DN_MASK) == 12, "MASK beats not delivered while paused");
    msg            = '0;
    msg.seq        = 8'd1;
    msg.epoch      = 8'd2;
    msg.rate.div   = 5'd16;
    rate_seq[p]    = 8'd2;
    rate_q[p].push_back(msg);
    wait_until_granted(p);
    check(rate_dones[p] == 3, $sformatf("%0d confirmations", rate_dones[p]));
    check(!part_status_o[p].paused, "row still paused after resume");
    wait_data_done(p);
    eng[p].finish_pass = 1'b1;
    eng[p].finish_req  = 1;
    wait_record(p, 1);
    check(rec_log[p][0] == expected_done_record(p), "record after pause before START");
    check_start_order(p);
  endtask

  // Read errors before and after START, and one for an idle partition
  task automatic test_axi_err();
    int p = 22;
    lhs_desc_t desc = good_desc(30);
    desc.w0.reseed = 1'b1;
    launch(p, desc, TOGGLE_PLAIN, 9);
    wait_until_granted(p);
    cycles(5);
    pulse_read_err(p);
    wait_record(p, 1);
    check(rec_log[p][0] == expected_end_record(p, STATUS_AXI_ERROR), "AXI error record after START");
    check(eng[p].outcome == OUT_ABORTED, "engine not aborted by the AXI error");
    check(count_rx(p, DN_ABORT) == 1, "ABORT count");
    release_held(p);
    wait_idle(p);

    desc = good_desc(8);
    desc.w0.mask_mode  = MASK_MEMORY;
    desc.w0.mask_count = 7'd2;
    hold_data[p] = 1'b1;
    launch(p, desc, TOGGLE_PLAIN, 9);
    `SESS_WAIT(part_status_o[p].row == ROW_STARTING, "row never reached STARTING")
    cycles(5);
    pulse_read_err(p);
    wait_record(p, 2);
    check(rec_log[p][1] == expected_end_record(p, STATUS_AXI_ERROR), "AXI error record before START");
    check(count_rx(p, DN_START) == 0 && count_rx(p, DN_ABORT) == 0, "engine touched by early AXI error");
    hold_data[p] = 1'b0;
    wait_idle(p);
    check(!part_status_o[p].held, "partition held after an early AXI error");

    pulse_read_err(p);
    pulse_abort(p);
    cycles(20);
    check(rec_log[p].size() == 2 && row_idle_o[p], "error or abort on an idle partition had an effect");
    check(ev_axi_err == 2, $sformatf("%0d AXI error events", ev_axi_err));
  endtask

  // Aborts raised by the engine itself, a short DONE, stall and load reports
  task automatic test_engine_abort();
    int p = 2;
    int recs = 0;
    int timeouts = 0;
    status_e statuses[2] = '{STATUS_QUIESCE_TIMEOUT, STATUS_INVALID_STATE};
    foreach (statuses[i]) begin
      launch(p, good_desc(8), TOGGLE_PLAIN, 10);
      wait_until_granted(p);
      eng[p].live    = 1'b0;
      eng[p].held    = 1'b1;
      eng[p].outcome = OUT_ABORTED;
      eng[p].send_iso(ISO_HELD);
      eng[p].push(UP_ABORTED, cur[p].tag, {59'd0, 1'b0, 4'(statuses[i])});
      recs++;
      wait_record(p, recs);
      check(rec_log[p][recs-1] == expected_end_record(p, statuses[i]),
            $sformatf("engine abort record %p", rec_log[p][recs-1]));
      check(part_status_o[p].held, "engine abort left the partition free");
      release_held(p);
      wait_idle(p);
    end

    // Stall, load and a DONE after only three RESULT words
    launch(p, good_desc(8), TOGGLE_PLAIN, 10);
    wait_until_granted(p);
    eng[p].push(UP_STALL, cur[p].tag, 64'h5A);
    eng[p].push(UP_LOADED, cur[p].tag, 64'd0);
    cycles(40);
    check(stalls[p] == 1 && stall_epochs[p] == 8'h5A, "stall not reported with its epoch");
    check(loads[p] == 1, "load not reported");
    check(part_status_o[p].paused, "stall did not pause the row");
    eng[p].live    = 1'b0;
    eng[p].outcome = OUT_DONE;
    for (int i = 0; i < 3; i++) begin
      eng[p].push(UP_RESULT, cur[p].tag, 64'(i));
    end
    eng[p].push(UP_DONE, cur[p].tag, 64'd0);
    recs++;
    wait_record(p, recs);
    check(rec_log[p][recs-1].status == STATUS_INVALID_STATE, "short DONE not INVALID_STATE");
    check(rec_log[p][recs-1] == expected_end_record(p, STATUS_INVALID_STATE),
          $sformatf("short DONE record %p", rec_log[p][recs-1]));
    wait_idle(p);

    // Five RESULT words before DONE
    launch(p, good_desc(8), TOGGLE_PLAIN, 10);
    wait_until_granted(p);
    eng[p].live    = 1'b0;
    eng[p].outcome = OUT_DONE;
    eng[p].make_result(cur[p].tag, 1'b1);
    for (int i = 0; i < 5; i++) begin
      eng[p].push(UP_RESULT, cur[p].tag, eng[p].result[i % RESULT_WORDS]);
    end
    eng[p].push(UP_DONE, cur[p].tag, 64'd0);
    recs++;
    wait_record(p, recs);
    check(rec_log[p][recs-1] == expected_end_record(p, STATUS_INVALID_STATE),
          $sformatf("long DONE record %p", rec_log[p][recs-1]));
    wait_idle(p);
    timeouts = ev_timeout;
    check(timeouts == 1 && ev_invalid == 3, $sformatf("%0d timeout and %0d invalid-state events",
                                                      timeouts, ev_invalid));
  endtask

  // Random sessions on eight partitions at once: completions, aborts, read
  // errors, engine resets and bad descriptors, each outcome against the model
  task automatic random_sessions(int p, int count);
    for (int k = 0; k < count; k++) begin
      automatic int action = $urandom_range(0, 99);
      automatic int recs = rec_log[p].size();
      automatic lhs_desc_t desc = good_desc(16);
      automatic status_e want;
      automatic bit started;
      if (action < 10) begin
        desc.w0.magic = 16'h0;
      end
      eng[p].outcome = OUT_NONE;
      launch(p, desc, toggle_mode_e'($urandom_range(0, 3)), $urandom_range(DIV_MIN, DIV_MAX));
      `SESS_WAIT(active_o[p] || rec_log[p].size() > recs, "session never admitted")
      if (action < 10) begin
        wait_record(p, recs + 1);
        check(rec_log[p][recs] == expected_end_record(p, STATUS_BAD_DESCRIPTOR),
              $sformatf("partition %0d: bad descriptor record %p", p, rec_log[p][recs]));
      end else if (action < 55) begin
        wait_until_granted(p);
        wait_data_done(p);
        eng[p].finish_pass = 1'($urandom);
        eng[p].finish_req  = 1;
        if (action < 25) begin
          cycles($urandom_range(0, 12));
          pulse_abort(p);
        end
        wait_record(p, recs + 1);
        if (eng[p].outcome == OUT_DONE) begin
          check(rec_log[p][recs] == expected_done_record(p),
                $sformatf("partition %0d: record %p after DONE", p, rec_log[p][recs]));
        end else begin
          check(rec_log[p][recs] == expected_end_record(p, STATUS_SOFTWARE_ABORT),
                $sformatf("partition %0d: record %p after a late abort", p, rec_log[p][recs]));
        end
      end else if (action < 85) begin
        cycles($urandom_range(0, 150));
        if (action < 70) begin
          pulse_abort(p);
          want = STATUS_SOFTWARE_ABORT;
        end else begin
          pulse_read_err(p);
          want = STATUS_AXI_ERROR;
        end
        wait_record(p, recs + 1);
        check(rec_log[p][recs] == expected_end_record(p, want),
              $sformatf("partition %0d: record %p after an abort", p, rec_log[p][recs]));
      end else begin
        cycles($urandom_range(0, 150));
        eng_rst_n[p] = 1'b0;
        cycles($urandom_range(1, 6));
        eng_rst_n[p] = 1'b1;
        wait_record(p, recs + 1);
        check(rec_log[p][recs] == expected_end_record(p, STATUS_ENGINE_RESET),
              $sformatf("partition %0d: record %p after an engine reset", p, rec_log[p][recs]));
        cycles(150);
      end

      // The partition is held exactly when the engine aborted a live session
      cycles(30);
      started = (eng[p].outcome == OUT_ABORTED || eng[p].outcome == OUT_LOST);
      check(part_status_o[p].held == started,
            $sformatf("partition %0d: held %0d, engine outcome %0d", p, part_status_o[p].held,
                      eng[p].outcome));
      if (part_status_o[p].held) begin
        release_held(p);
      end
      wait_idle(p);
    end
  endtask

  task automatic test_random();
    int parts[8] = '{1, 6, 8, 10, 13, 16, 18, 21};
    fork
      begin
        foreach (parts[i]) begin
          automatic int p = parts[i];
          fork
            random_sessions(p, 10);
          join_none
        end
        for (int k = 0; k < 40; k++) begin
          cycles($urandom_range(50, 400));
          rec_ready_pct  = $urandom_range(5, 100);
          desc_ready_pct = $urandom_range(10, 100);
        end
        wait fork;
      end
    join
  endtask

  // ===========================================================================
  // Unverified repair flag
  // ===========================================================================

  // Every clock has an edge at time zero under Verilator, before a reset
  // held from time zero has acted, so the check starts after it
  always @(posedge clk) begin
    if (!rst_n) begin
      check(unverified_o === '0 || $time == 0, "unverified_o set in reset");
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        if (unverified_o[p] === 1'b1) begin
          unverified_seen[p]++;
        end
      end
    end
  end

  // Every ISO_STATUS that carries the flag gives exactly one pulse of its
  // partition, and no other message gives one
  task automatic check_unverified(string when);
    cycles(60);
    for (int p = 0; p < NUM_PART; p++) begin
      check(unverified_seen[p] == eng[p].unverified_sent,
            $sformatf("%s: partition %0d, %0d unverified pulses for %0d flagged ISO_STATUS", when,
                      p, unverified_seen[p], eng[p].unverified_sent));
    end
  endtask

  task automatic test_unverified();
    int p = 7;
    int q = 9;

    // Held report of an aborted engine, on a stale tag, and without the flag
    eng[p].held       = 1'b1;
    eng[p].unverified = 1'b1;
    eng[p].send_iso(ISO_HELD);
    check_unverified("held report");
    check(unverified_seen[p] == 1, "no pulse for a flagged held report");
    check(part_status_o[p].held, "flagged held report did not set HELD");
    eng[p].unverified = 1'b0;
    eng[p].send_iso(ISO_HELD);
    check_unverified("report without the flag");

    // Back-to-back reports each set the bit again
    eng[p].unverified = 1'b1;
    repeat (3) eng[p].send_iso(ISO_HELD);
    check_unverified("three flagged reports");
    check(unverified_seen[p] == 4, "repeated reports not each counted");

    // The release answer still carries the flag, which only the engine clears
    release_held(p);
    check_unverified("release answer");
    check(unverified_seen[p] == 5, "release answer not counted");
    eng[p].unverified = 1'b0;

    // A flagged report during a live session of that partition, with its own
    // tag and a stale one, leaves the session running
    launch(q, good_desc(12), TOGGLE_PLAIN, 8);
    wait_until_granted(q);
    eng[q].unverified = 1'b1;
    eng[q].send_iso(ISO_READY);
    begin
      iso_msg_t stale;
      stale            = '0;
      stale.state      = ISO_READY;
      stale.live       = 1'b1;
      stale.unverified = 1'b1;
      eng[q].push(UP_ISO_STATUS, eng[q].live_tag - 1'b1, 64'(stale));
    end
    check_unverified("live session");
    check(unverified_seen[q] == 2, "flagged reports of a live session not both counted");
    check(active_o[q], "flagged report ended a live session");
    eng[q].unverified = 1'b0;
    wait_data_done(q);
    eng[q].finish_pass = 1'b1;
    eng[q].finish_req  = 1;
    wait_record(q, 1);
    wait_idle(q);

    // Central reset: the held report after the link returns carries the
    // flag, and pulses counted before the reset are not repeated
    eng[p].held       = 1'b1;
    eng[p].unverified = 1'b1;
    eng[p].send_iso(ISO_HELD);
    check_unverified("before the central reset");
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    for (int k = 0; k < NUM_PART; k++) begin
      unverified_seen[k] = 0;
      eng[k].unverified_sent = 0;
      tag_ctr[k] = '0;
    end
    cycles(300);
    check(part_status_o[p].held, "held partition not reported after the central reset");
    check(unverified_seen[p] == 1, "held report after the central reset gave no pulse");
    check_unverified("after the central reset");
    eng[p].unverified = 1'b0;
    release_held(p);
    check_unverified("release after the central reset");
  endtask

  `include "tb_lhs_sess_mem.svh"

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    `LHS_TB_SEED(seed)
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "basic";
    end
    for (int p = 0; p < NUM_PART; p++) begin
      tag_ctr[p]    = '0;
      admits[p]     = 0;
      ends[p]       = 0;
      credits[p]    = 0;
      stalls[p]     = 0;
      loads[p]      = 0;
      rate_seq[p]   = '0;
      hold_reads[p] = 1'b0;
      hold_data[p]  = 1'b0;
      hold_desc[p]  = 1'b0;
    end
    #1;
    for (int p = 0; p < NUM_PART; p++) begin
      automatic int q = p;
      eng[p] = new(p, vifs[p]);
      fork
        eng[q].run();
      join_none
    end
    cycles(5);
    rst_n     = 1'b1;
    eng_rst_n = '1;
    cycles(150);
    check(row_idle_o == '1, "rows not idle once the links are up");

    case (test_name)
      "basic":       test_basic();
      "ctrl_prio":   test_ctrl_prio();
      "tags":        test_tags();
      "abort_race":  test_abort_race();
      "record_hold": test_record_hold();
      "link_down":   test_link_down();
      "bad_desc":    test_bad_desc();
      "launch_order": test_launch_order();
      "pause_start": test_pause_start();
      "axi_err":     test_axi_err();
      "engine_abort": test_engine_abort();
      "random":      test_random();
      "unverified":  test_unverified();
      "mem_basic":   test_mem_basic();
      "mem_start_hold": test_mem_start_hold();
      "mem_bad_desc": test_mem_bad_desc();
      "mem_slot":    test_mem_slot();
      "mem_link_loss": test_mem_link_loss();
      "mem_abort":   test_mem_abort();
      "mem_partial_unverified": test_mem_partial_unverified();
      "mem_late_link_loss": test_mem_late_link_loss();
      "mem_random":  test_mem_random();
      default:       fail($sformatf("unknown test %s", test_name));
    endcase

    cycles(50);
    for (int p = 0; p < NUM_PART; p++) begin
      check(unverified_seen[p] <= eng[p].unverified_sent,
            $sformatf("partition %0d: %0d unverified pulses, %0d flagged ISO_STATUS sent", p,
                      unverified_seen[p], eng[p].unverified_sent));
      check(rec_log[p].size() == ends[p],
            $sformatf("partition %0d: %0d records for %0d ends", p, rec_log[p].size(), ends[p]));
    end
    begin
      automatic int total = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        total += rec_log[p].size();
      end
      $display("%s: %0d sessions admitted, %0d records", test_name, admits.sum(), total);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d check(s) failed", errors);
    end
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "timeout");
  end

endmodule

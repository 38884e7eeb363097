// =============================================================================
// lhs_sess.sv
// Session table and central link ends
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Links
  output link_fwd_t [NUM_PART-1:0] down_fwd_o,
  input  link_bwd_t [NUM_PART-1:0] down_bwd_i,
  input  link_fwd_t [NUM_PART-1:0] up_fwd_i,
  output link_bwd_t [NUM_PART-1:0] up_bwd_o,

  // Token manager
  input  logic                                admit_i,
  input  logic      [  PART_W-1:0]            admit_part_i,
  input  lhs_cmd_t                            admit_cmd_i,
  input  logic      [NUM_PART-1:0]            rate_req_i,
  input  rate_msg_t [NUM_PART-1:0]            rate_msg_i,
  output logic      [NUM_PART-1:0]            rate_ready_o,
  output logic      [NUM_PART-1:0]            iso_ready_o,
  output logic      [NUM_PART-1:0]            rate_done_o,
  output rate_msg_t [NUM_PART-1:0]            rate_done_msg_o,
  output logic      [NUM_PART-1:0]            stall_o,
  output logic      [NUM_PART-1:0][SEQ_W-1:0] stall_epoch_o,
  output logic      [NUM_PART-1:0]            loaded_o,
  output logic      [NUM_PART-1:0]            end_o,

  // Scheduler
  output logic [NUM_PART-1:0] row_idle_o,
  output logic [NUM_PART-1:0] active_o,

  // Registers
  input  logic                            sw_abort_i,
  input  logic             [  PART_W-1:0] sw_abort_part_i,
  input  logic                            sw_release_i,
  input  logic             [  PART_W-1:0] sw_release_part_i,
  output lhs_part_status_t [NUM_PART-1:0] part_status_o,
  output logic             [NUM_PART-1:0] unverified_o,
  output lhs_events_t                     events_o,

  // Descriptor reads
  output logic                  desc_req_o,
  output logic [    PART_W-1:0] desc_req_part_o,
  output logic [AXI_ADDR_W-1:0] desc_req_addr_o,
  output logic [DESC_IDX_W-1:0] desc_req_len_o,
  output logic [DESC_IDX_W-1:0] desc_req_first_o,
  output logic                  desc_req_hold_o,
  input  logic                  desc_req_ready_i,
  input  logic                  desc_valid_i,
  input  logic [    PART_W-1:0] desc_part_i,
  input  logic [          63:0] desc_word_i,
  input  logic [DESC_IDX_W-1:0] desc_index_i,
  input  logic                  desc_err_i,
  output logic [  NUM_PART-1:0] desc_room_o,

  // Memory streams
  output logic                      stream_start_o,
  output logic     [    PART_W-1:0] stream_part_o,
  output logic     [     TAG_W-1:0] stream_tag_o,
  output logic     [AXI_ADDR_W-1:0] stream_seed_addr_o,
  output logic     [          21:0] stream_seed_words_o,
  output logic     [AXI_ADDR_W-1:0] stream_mask_addr_o,
  output logic     [           8:0] stream_mask_beats_o,
  output logic     [AXI_ADDR_W-1:0] stream_exp_addr_o,
  output logic     [          21:0] stream_exp_words_o,
  input  logic                      data_valid_i,
  input  logic     [    PART_W-1:0] data_part_i,
  input  lhs_msg_t                  data_msg_i,
  output logic     [  NUM_PART-1:0] data_room_o,
  input  logic     [  NUM_PART-1:0] mask_done_i,
  output logic                      seed_credit_o,
  output logic                      exp_credit_o,
  output logic     [    PART_W-1:0] credit_part_o,
  output logic     [          15:0] credit_count_o,
  input  logic                      read_err_i,
  input  logic     [    PART_W-1:0] read_err_part_i,
  input  logic     [  NUM_PART-1:0] reads_idle_i,
  output logic                      stream_stop_o,
  output logic     [    PART_W-1:0] stream_stop_part_o,

  // Records. A memory record is laid out as lhs_mem_record_t, a memory
  // session's record as lhs_mem_sess_record_t.
  output logic        rec_valid_o,
  output lhs_record_t rec_o,
  output logic        rec_memory_o,
  input  logic        rec_ready_i
);

  localparam int unsigned PART_SPAN = 1 << PART_W;

  // ===========================================================================
  // Row signals
  // ===========================================================================

  logic         [NUM_PART-1:0]                 fetch_req;
  logic         [NUM_PART-1:0][AXI_ADDR_W-1:0] fetch_addr;
  toggle_mode_e [NUM_PART-1:0]                 row_mode;
  launch_e      [NUM_PART-1:0]                 row_launch;
  sess_kind_e   [NUM_PART-1:0]                 row_kind;
  logic         [NUM_PART-1:0][     TAG_W-1:0] row_tag;
  logic         [NUM_PART-1:0]                 row_admitted;
  logic         [NUM_PART-1:0]                 row_starting;
  logic         [NUM_PART-1:0]                 fetch_issued;
  logic         [NUM_PART-1:0]                 slot_owned;
  logic         [NUM_PART-1:0]                 chk_done;
  logic                                        chk_ok;
  logic                                        chk_err;
  logic         [         8:0]                 chk_mask_beats;
  logic         [NUM_PART-1:0]                 cfg_valid;
  logic         [        63:0]                 cfg_word;
  logic                                        cfg_last;
  logic         [NUM_PART-1:0]                 cfg_ready;
  logic         [NUM_PART-1:0][          15:0] seed_cred;
  logic         [NUM_PART-1:0][          15:0] exp_cred;
  logic         [NUM_PART-1:0]                 seed_take;
  logic         [NUM_PART-1:0]                 exp_take;
  logic         [NUM_PART-1:0]                 stop_pend;
  logic         [NUM_PART-1:0]                 stop_take;
  logic         [NUM_PART-1:0]                 rec_pend;
  sess_rec_t    [NUM_PART-1:0]                 row_rec;
  logic         [NUM_PART-1:0]                 rec_load;
  logic         [NUM_PART-1:0]                 rec_accept;
  logic         [NUM_PART-1:0]                 ev_bad_desc;
  logic         [NUM_PART-1:0]                 ev_axi_err;
  logic         [NUM_PART-1:0]                 ev_engine_reset;
  logic         [NUM_PART-1:0]                 ev_link_down;
  logic         [NUM_PART-1:0]                 ev_timeout;
  logic         [NUM_PART-1:0]                 ev_invalid;

  // ===========================================================================
  // Rows
  // ===========================================================================

  for (genvar p = 0; p < NUM_PART; p++) begin : g_row
    lhs_sess_row u_row (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .admit_i          (admit_i && (admit_part_i == PART_W'(p))),
      .admit_cmd_i      (admit_cmd_i),
      .rate_req_i       (rate_req_i[p]),
      .rate_msg_i       (rate_msg_i[p]),
      .rate_ready_o     (rate_ready_o[p]),
      .iso_ready_o      (iso_ready_o[p]),
      .rate_done_o      (rate_done_o[p]),
      .rate_done_msg_o  (rate_done_msg_o[p]),
      .stall_o          (stall_o[p]),
      .stall_epoch_o    (stall_epoch_o[p]),
      .loaded_o         (loaded_o[p]),
      .end_o            (end_o[p]),
      .row_idle_o       (row_idle_o[p]),
      .active_o         (active_o[p]),
      .sw_abort_i       (sw_abort_i && (sw_abort_part_i == PART_W'(p))),
      .sw_release_i     (sw_release_i && (sw_release_part_i == PART_W'(p))),
      .part_status_o    (part_status_o[p]),
      .unverified_o     (unverified_o[p]),
      .fetch_req_o      (fetch_req[p]),
      .fetch_addr_o     (fetch_addr[p]),
      .mode_o           (row_mode[p]),
      .launch_o         (row_launch[p]),
      .kind_o           (row_kind[p]),
      .tag_o            (row_tag[p]),
      .admitted_o       (row_admitted[p]),
      .starting_o       (row_starting[p]),
      .fetch_issued_i   (fetch_issued[p]),
      .slot_owned_i     (slot_owned[p]),
      .chk_done_i       (chk_done[p]),
      .chk_ok_i         (chk_ok),
      .chk_err_i        (chk_err),
      .chk_mask_beats_i (chk_mask_beats),
      .cfg_valid_i      (cfg_valid[p]),
      .cfg_word_i       (cfg_word),
      .cfg_last_i       (cfg_last),
      .cfg_ready_o      (cfg_ready[p]),
      .data_valid_i     (data_valid_i && (data_part_i == PART_W'(p))),
      .data_msg_i       (data_msg_i),
      .data_room_o      (data_room_o[p]),
      .mask_done_i      (mask_done_i[p]),
      .read_err_i       (read_err_i && (read_err_part_i == PART_W'(p))),
      .reads_idle_i     (reads_idle_i[p]),
      .seed_cred_o      (seed_cred[p]),
      .exp_cred_o       (exp_cred[p]),
      .seed_take_i      (seed_take[p]),
      .exp_take_i       (exp_take[p]),
      .stop_pend_o      (stop_pend[p]),
      .stop_take_i      (stop_take[p]),
      .rec_pend_o       (rec_pend[p]),
      .rec_o            (row_rec[p]),
      .rec_load_i       (rec_load[p]),
      .rec_accept_i     (rec_accept[p]),
      .ev_bad_desc_o    (ev_bad_desc[p]),
      .ev_axi_err_o     (ev_axi_err[p]),
      .ev_engine_reset_o(ev_engine_reset[p]),
      .ev_link_down_o   (ev_link_down[p]),
      .ev_timeout_o     (ev_timeout[p]),
      .ev_invalid_o     (ev_invalid[p]),
      .down_fwd_o       (down_fwd_o[p]),
      .down_bwd_i       (down_bwd_i[p]),
      .up_fwd_i         (up_fwd_i[p]),
      .up_bwd_o         (up_bwd_o[p])
    );
  end

  // Arbiter indices read these copies, which read zero past the last partition.
  logic [PART_SPAN-1:0][15:0] seed_cred_padded;
  logic [PART_SPAN-1:0][15:0] exp_cred_padded;

  always_comb begin
    seed_cred_padded               = '0;
    seed_cred_padded[NUM_PART-1:0] = seed_cred;
    exp_cred_padded                = '0;
    exp_cred_padded[NUM_PART-1:0]  = exp_cred;
  end

  // ===========================================================================
  // Descriptor fetch and check
  // ===========================================================================

  lhs_sess_check u_check (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fetch_req_i        (fetch_req),
    .fetch_addr_i       (fetch_addr),
    .mode_i             (row_mode),
    .launch_i           (row_launch),
    .kind_i             (row_kind),
    .tag_i              (row_tag),
    .row_admitted_i     (row_admitted),
    .row_starting_i     (row_starting),
    .reads_idle_i       (reads_idle_i),
    .fetch_issued_o     (fetch_issued),
    .slot_owned_o       (slot_owned),
    .chk_done_o         (chk_done),
    .chk_ok_o           (chk_ok),
    .chk_err_o          (chk_err),
    .chk_mask_beats_o   (chk_mask_beats),
    .cfg_ready_i        (cfg_ready),
    .cfg_valid_o        (cfg_valid),
    .cfg_word_o         (cfg_word),
    .cfg_last_o         (cfg_last),
    .desc_req_o         (desc_req_o),
    .desc_req_part_o    (desc_req_part_o),
    .desc_req_addr_o    (desc_req_addr_o),
    .desc_req_len_o     (desc_req_len_o),
    .desc_req_first_o   (desc_req_first_o),
    .desc_req_hold_o    (desc_req_hold_o),
    .desc_req_ready_i   (desc_req_ready_i),
    .desc_valid_i       (desc_valid_i),
    .desc_part_i        (desc_part_i),
    .desc_word_i        (desc_word_i),
    .desc_index_i       (desc_index_i),
    .desc_err_i         (desc_err_i),
    .desc_room_o        (desc_room_o),
    .stream_start_o     (stream_start_o),
    .stream_part_o      (stream_part_o),
    .stream_tag_o       (stream_tag_o),
    .stream_seed_addr_o (stream_seed_addr_o),
    .stream_seed_words_o(stream_seed_words_o),
    .stream_mask_addr_o (stream_mask_addr_o),
    .stream_mask_beats_o(stream_mask_beats_o),
    .stream_exp_addr_o  (stream_exp_addr_o),
    .stream_exp_words_o (stream_exp_words_o)
  );

  // ===========================================================================
  // Credit forwarding
  // ===========================================================================

  logic [NUM_PART-1:0] seed_pend;
  logic [NUM_PART-1:0] cred_req;
  logic [NUM_PART-1:0] cred_grant;
  logic [  PART_W-1:0] cred_idx;
  logic                cred_valid;
  logic                cred_seed;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      seed_pend[p] = (seed_cred[p] != '0);
      cred_req[p]  = seed_pend[p] || (exp_cred[p] != '0);
    end
  end

  lhs_sess_arb #(
    .N    (NUM_PART),
    .IDX_W(PART_W)
  ) u_cred_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (cred_req),
    .take_i (cred_valid),
    .valid_o(cred_valid),
    .grant_o(cred_grant),
    .index_o(cred_idx)
  );

  assign cred_seed = |(cred_grant & seed_pend);
  assign seed_take = (cred_valid && cred_seed) ? cred_grant : '0;
  assign exp_take  = (cred_valid && !cred_seed) ? cred_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_credit_o  <= 1'b0;
      exp_credit_o   <= 1'b0;
      credit_part_o  <= '0;
      credit_count_o <= '0;
    end else begin
      seed_credit_o <= cred_valid && cred_seed;
      exp_credit_o  <= cred_valid && !cred_seed;
      if (cred_valid) begin
        credit_part_o  <= cred_idx;
        credit_count_o <= cred_seed ? seed_cred_padded[cred_idx] : exp_cred_padded[cred_idx];
      end
    end
  end

  // ===========================================================================
  // Stream stop
  // ===========================================================================

  logic [NUM_PART-1:0] stop_grant;
  logic [  PART_W-1:0] stop_idx;
  logic                stop_valid;

  lhs_sess_arb #(
    .N    (NUM_PART),
    .IDX_W(PART_W)
  ) u_stop_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (stop_pend),
    .take_i (stop_valid),
    .valid_o(stop_valid),
    .grant_o(stop_grant),
    .index_o(stop_idx)
  );

  assign stop_take = stop_valid ? stop_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_stop_o      <= 1'b0;
      stream_stop_part_o <= '0;
    end else begin
      stream_stop_o <= stop_valid;
      if (stop_valid) begin
        stream_stop_part_o <= stop_idx;
      end
    end
  end

  // ===========================================================================
  // Record output
  // ===========================================================================

  logic [NUM_PART-1:0] rec_grant;
  logic [  PART_W-1:0] rec_idx;
  logic                rec_arb_valid;
  logic                rec_free;
  logic                rec_take;
  logic [  PART_W-1:0] rec_part_q;

  assign rec_free = !rec_valid_o || rec_ready_i;
  assign rec_take = rec_free && rec_arb_valid;

  lhs_sess_arb #(
    .N    (NUM_PART),
    .IDX_W(PART_W)
  ) u_rec_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (rec_pend),
    .take_i (rec_take),
    .valid_o(rec_arb_valid),
    .grant_o(rec_grant),
    .index_o(rec_idx)
  );

  assign rec_load = rec_take ? rec_grant : '0;

  always_comb begin
    rec_accept = '0;
    if (rec_valid_o && rec_ready_i) begin
      rec_accept[rec_part_q] = 1'b1;
    end
  end

  // Layout of the record offered by the winning row
  sess_rec_t            rec_src;
  lhs_record_t          rec_words;
  lhs_record_t          rec_logic;
  lhs_mem_record_t      rec_mem;
  lhs_mem_sess_record_t rec_sess;
  status_e              mem_status;
  lhs_record_t          rec_next;

  // The grant is one-hot, so the selection is an AND-OR over the rows
  always_comb begin
    rec_src = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (rec_grant[p]) begin
        rec_src = rec_src | row_rec[p];
      end
    end
  end

  always_comb begin
    rec_words = lhs_record_t'(rec_src.words);
    rec_logic = '0;
    if (rec_src.status == STATUS_PASS || rec_src.status == STATUS_FAIL) begin
      rec_logic = rec_words;
    end
    rec_logic.status = rec_src.status;
    rec_logic.tag    = rec_src.tag;
    rec_logic.part   = rec_idx;
    rec_logic.launch = rec_words.launch;

    rec_mem          = lhs_mem_record_t'({64'd0, rec_src.words[2:0]});
    rec_mem.kind     = KIND_MEMORY;
    rec_mem.tag      = rec_src.tag;
    rec_mem.part     = rec_idx;

    // A session that ended with DONE passes when no memory was UNREPAIRABLE
    // or FAIL.
    mem_status       = rec_src.status;
    if (mem_status == STATUS_PASS && (rec_src.unrepairable != '0 || rec_src.failed != '0)) begin
      mem_status = STATUS_FAIL;
    end

    rec_sess                  = '0;
    rec_sess.part             = rec_idx;
    rec_sess.kind             = KIND_MEMORY;
    rec_sess.status           = mem_status;
    rec_sess.tag              = rec_src.tag;
    rec_sess.pass             = (mem_status == STATUS_PASS);
    rec_sess.first_not_pass   = rec_src.first_not_pass;
    rec_sess.not_pass_valid   = rec_src.not_pass_valid;
    rec_sess.tested           = rec_src.tested;
    rec_sess.repaired         = rec_src.repaired;
    rec_sess.unrepairable     = rec_src.unrepairable;
    rec_sess.failed           = rec_src.failed;
    rec_sess.unverified_valid = rec_src.unverified_valid;
    rec_sess.unverified_index = rec_src.unverified_index;
    rec_sess.unverified       = rec_src.unverified;
    rec_sess.written          = rec_src.tested;
    if (mem_status == STATUS_PASS || mem_status == STATUS_FAIL) begin
      {rec_sess.stalls, rec_sess.throttles, rec_sess.cycles} = rec_src.words[3];
    end

    if (rec_src.kind == KIND_LOGIC) begin
      rec_next = rec_logic;
    end else if (!rec_src.session) begin
      rec_next = lhs_record_t'(rec_mem);
    end else begin
      rec_next = lhs_record_t'(rec_sess);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_o  <= 1'b0;
      rec_o        <= '0;
      rec_memory_o <= 1'b0;
      rec_part_q   <= '0;
    end else if (rec_free) begin
      rec_valid_o <= rec_arb_valid;
      if (rec_arb_valid) begin
        rec_o        <= rec_next;
        rec_memory_o <= (rec_src.kind == KIND_MEMORY) && !rec_src.session;
        rec_part_q   <= rec_idx;
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    events_o                 = '0;
    events_o.bad_descriptor  = |ev_bad_desc;
    events_o.axi_error       = |ev_axi_err;
    events_o.engine_reset    = |ev_engine_reset;
    events_o.link_down       = |ev_link_down;
    events_o.quiesce_timeout = |ev_timeout;
    events_o.invalid_state   = |ev_invalid;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_rec_stable, (rec_valid_o && !rec_ready_i) |=> (rec_valid_o && $stable(rec_o)
                            && $stable(rec_memory_o)), clk_i, rst_ni)
  `LHS_ASSERT(a_admit_part, admit_i |-> (admit_part_i < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_admit_cmd_part, admit_i |-> (admit_cmd_i.part == admit_part_i), clk_i, rst_ni)
  `LHS_ASSERT(a_data_part, data_valid_i |-> (data_part_i < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_stream_start_live, stream_start_o |-> active_o[stream_part_o], clk_i, rst_ni)
  `LHS_ASSERT(a_end_not_active, (end_o & active_o) == '0, clk_i, rst_ni)
  `LHS_ASSERT(a_idle_not_active, (row_idle_o & active_o) == '0, clk_i, rst_ni)

endmodule

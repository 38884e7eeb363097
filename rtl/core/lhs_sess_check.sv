// =============================================================================
// lhs_sess_check.sv
// Descriptor fetch, check and configuration slots
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_check
  import lhs_pkg::*;
  import lhs_dma_pkg::DESC_IDX_W;
#(
  parameter int unsigned NUM_SLOTS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // Rows
  input  logic         [NUM_PART-1:0]                 fetch_req_i,
  input  logic         [NUM_PART-1:0][AXI_ADDR_W-1:0] fetch_addr_i,
  input  toggle_mode_e [NUM_PART-1:0]                 mode_i,
  input  launch_e      [NUM_PART-1:0]                 launch_i,
  input  sess_kind_e   [NUM_PART-1:0]                 kind_i,
  input  logic         [NUM_PART-1:0][     TAG_W-1:0] tag_i,
  input  logic         [NUM_PART-1:0]                 row_admitted_i,
  input  logic         [NUM_PART-1:0]                 row_starting_i,
  input  logic         [NUM_PART-1:0]                 reads_idle_i,
  output logic         [NUM_PART-1:0]                 fetch_issued_o,
  output logic         [NUM_PART-1:0]                 slot_owned_o,

  // Check result, one row per cycle
  output logic [NUM_PART-1:0] chk_done_o,
  output logic                chk_ok_o,
  output logic                chk_err_o,
  output logic [         8:0] chk_mask_beats_o,

  // Configuration words towards the links
  input  logic [NUM_PART-1:0] cfg_ready_i,
  output logic [NUM_PART-1:0] cfg_valid_o,
  output logic [        63:0] cfg_word_o,
  output logic                cfg_last_o,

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

  // Stream start
  output logic                  stream_start_o,
  output logic [    PART_W-1:0] stream_part_o,
  output logic [     TAG_W-1:0] stream_tag_o,
  output logic [AXI_ADDR_W-1:0] stream_seed_addr_o,
  output logic [          21:0] stream_seed_words_o,
  output logic [AXI_ADDR_W-1:0] stream_mask_addr_o,
  output logic [           8:0] stream_mask_beats_o,
  output logic [AXI_ADDR_W-1:0] stream_exp_addr_o,
  output logic [          21:0] stream_exp_words_o
);

  localparam int unsigned SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned PART_SPAN = 1 << PART_W;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned ENTRY_SPAN = 1 << ENTRY_W;

  // A memory descriptor passes through a slot as a ring of this many words,
  // while a logic descriptor keeps its CONFIG_WORDS words until its check ends.
  localparam int unsigned RING_WORDS = 4;
  localparam int unsigned RING_W = 2;

  // Memory descriptor words: the first read, and where the entries start
  localparam logic [DESC_IDX_W-1:0] FIRST_WORDS = DESC_IDX_W'(DESC_WORDS);
  localparam logic [DESC_IDX_W-1:0] ENTRY_START = DESC_IDX_W'(MDESC_HEADER_WORDS);

  // The slot arrays are read with unguarded slot indices, so every index value
  // must name a slot.
  if (NUM_SLOTS != (1 << SLOT_W)) begin : g_bad_num_slots
    $error("lhs_sess_check: NUM_SLOTS must be a power of two");
  end

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_FETCH = 2'd1,
    SLOT_CHECK = 2'd2,
    SLOT_PUSH  = 2'd3
  } slot_state_e;

  // ===========================================================================
  // Per-partition inputs
  // ===========================================================================

  // Partition numbers index these copies, which read zero past the last
  // partition. A read of the ports themselves would be unknown there.
  logic         [PART_SPAN-1:0][AXI_ADDR_W-1:0] fetch_addr;
  toggle_mode_e [PART_SPAN-1:0]                 mode;
  launch_e      [PART_SPAN-1:0]                 launch;
  sess_kind_e   [PART_SPAN-1:0]                 kind;
  logic         [PART_SPAN-1:0][     TAG_W-1:0] tag;
  logic         [PART_SPAN-1:0]                 row_admitted;
  logic         [PART_SPAN-1:0]                 row_starting;
  logic         [PART_SPAN-1:0]                 reads_idle;
  logic         [PART_SPAN-1:0]                 cfg_ready;

  always_comb begin
    fetch_addr                 = '0;
    fetch_addr[NUM_PART-1:0]   = fetch_addr_i;
    mode                       = '{default: TOGGLE_PLAIN};
    mode[NUM_PART-1:0]         = mode_i;
    launch                     = '{default: LAUNCH_LOC};
    launch[NUM_PART-1:0]       = launch_i;
    kind                       = '{default: KIND_LOGIC};
    kind[NUM_PART-1:0]         = kind_i;
    tag                        = '0;
    tag[NUM_PART-1:0]          = tag_i;
    row_admitted               = '0;
    row_admitted[NUM_PART-1:0] = row_admitted_i;
    row_starting               = '0;
    row_starting[NUM_PART-1:0] = row_starting_i;
    reads_idle                 = '0;
    reads_idle[NUM_PART-1:0]   = reads_idle_i;
    cfg_ready                  = '0;
    cfg_ready[NUM_PART-1:0]    = cfg_ready_i;
  end

  // ===========================================================================
  // Slot storage
  // ===========================================================================

  slot_state_e  [NUM_SLOTS-1:0]                         slot_state_q;
  logic         [NUM_SLOTS-1:0]                         slot_accepted_q;
  logic         [NUM_SLOTS-1:0]                         slot_memory_q;
  logic         [NUM_SLOTS-1:0]                         slot_more_q;
  logic         [NUM_SLOTS-1:0]                         slot_received_q;
  logic         [NUM_SLOTS-1:0][      PART_W-1:0]       slot_part_q;
  toggle_mode_e [NUM_SLOTS-1:0]                         slot_mode_q;
  launch_e      [NUM_SLOTS-1:0]                         slot_launch_q;
  logic         [NUM_SLOTS-1:0][CONFIG_WORDS-1:0][63:0] slot_word_q;
  logic         [NUM_SLOTS-1:0]                         slot_bad_q;
  logic         [NUM_SLOTS-1:0]                         slot_err_q;
  logic         [NUM_SLOTS-1:0][  DESC_IDX_W-1:0]       slot_push_idx_q;
  logic         [NUM_SLOTS-1:0][  DESC_IDX_W-1:0]       slot_stored_q;
  logic         [NUM_SLOTS-1:0][            21:0]       slot_seed_words_q;
  logic         [NUM_SLOTS-1:0][             8:0]       slot_mask_beats_q;
  logic         [NUM_SLOTS-1:0][            21:0]       slot_exp_words_q;
  logic         [NUM_SLOTS-1:0][  AXI_ADDR_W-1:0]       slot_seed_addr_q;
  logic         [NUM_SLOTS-1:0][  AXI_ADDR_W-1:0]       slot_mask_addr_q;
  logic         [NUM_SLOTS-1:0][  AXI_ADDR_W-1:0]       slot_exp_addr_q;

  // Memory descriptor header and the entry word 0 in force
  logic         [NUM_SLOTS-1:0][ MEM_COUNT_W-1:0]       slot_count_q;
  logic         [NUM_SLOTS-1:0][             3:0]       slot_elements_q;
  logic         [NUM_SLOTS-1:0][             1:0]       slot_spare_rows_q;
  logic         [NUM_SLOTS-1:0][             1:0]       slot_spare_ios_q;
  logic         [NUM_SLOTS-1:0][  MEM_ADDR_W-1:0]       slot_row_mask_q;
  logic         [NUM_SLOTS-1:0][ MEM_WIDTH_W-1:0]       slot_width_q;

  logic         [NUM_SLOTS-1:0]                         slot_free;
  logic                                                 any_free;
  logic         [   SLOT_W-1:0]                         free_idx;
  logic         [NUM_SLOTS-1:0]                         slot_live;
  logic         [NUM_SLOTS-1:0][  DESC_IDX_W-1:0]       slot_total;

  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      slot_free[s] = (slot_state_q[s] == SLOT_FREE);
      if (slot_free[s]) begin
        any_free = 1'b1;
        free_idx = SLOT_W'(s);
      end
    end
  end

  // A memory slot serves its session while the row is ADMITTED or STARTING
  // and no word has failed. Its descriptor is 4 + 2 x COUNT words long.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_live[s]  = (row_admitted[slot_part_q[s]] || row_starting[slot_part_q[s]])
                   && !slot_bad_q[s] && !slot_err_q[s];
      slot_total[s] = ENTRY_START + DESC_IDX_W'({slot_count_q[s], 1'b0});
    end
  end

  always_comb begin
    slot_owned_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state_q[s] != SLOT_FREE) begin
        slot_owned_o[slot_part_q[s]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Descriptor request
  // ===========================================================================

  logic                  req_valid_q;
  logic [    PART_W-1:0] req_part_q;
  logic [AXI_ADDR_W-1:0] req_addr_q;
  logic [DESC_IDX_W-1:0] req_len_q;
  logic [DESC_IDX_W-1:0] req_first_q;
  logic                  req_hold_q;
  logic [    SLOT_W-1:0] req_slot_q;
  logic                  req_free;
  logic                  issue;
  logic                  fetch_arb_valid;
  logic [  NUM_PART-1:0] fetch_grant;
  logic [    PART_W-1:0] fetch_idx;
  logic [ NUM_SLOTS-1:0] more_req;
  logic                  more_any;
  logic [    SLOT_W-1:0] more_idx;
  logic                  issue_more;
  logic [    PART_W-1:0] more_part;

  // The rest of a memory descriptor is read as soon as its word 0 has passed,
  // ahead of any new descriptor.
  always_comb begin
    more_any = 1'b0;
    more_idx = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      more_req[s] = (slot_state_q[s] == SLOT_FETCH) && slot_more_q[s] && slot_live[s];
      if (more_req[s]) begin
        more_any = 1'b1;
        more_idx = SLOT_W'(s);
      end
    end
  end

  assign more_part  = slot_part_q[more_idx];
  assign req_free   = !req_valid_q || desc_req_ready_i;
  assign issue_more = req_free && more_any;
  assign issue      = req_free && !more_any && any_free && fetch_arb_valid;

  lhs_sess_arb #(
    .N    (NUM_PART),
    .IDX_W(PART_W)
  ) u_fetch_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (fetch_req_i),
    .take_i (issue),
    .valid_o(fetch_arb_valid),
    .grant_o(fetch_grant),
    .index_o(fetch_idx)
  );

  assign fetch_issued_o = issue ? fetch_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_part_q  <= '0;
      req_addr_q  <= '0;
      req_len_q   <= '0;
      req_first_q <= '0;
      req_hold_q  <= 1'b0;
      req_slot_q  <= '0;
    end else if (req_free) begin
      req_valid_q <= issue || issue_more;
      if (issue_more) begin
        req_part_q  <= more_part;
        req_addr_q  <= {fetch_addr[more_part][AXI_ADDR_W-1:6] + (AXI_ADDR_W - 6)'(1), 6'b000000};
        req_len_q   <= slot_total[more_idx] - FIRST_WORDS;
        req_first_q <= FIRST_WORDS;
        req_hold_q  <= 1'b1;
        req_slot_q  <= more_idx;
      end else if (issue) begin
        req_part_q  <= fetch_idx;
        req_addr_q  <= fetch_addr[fetch_idx];
        req_len_q   <= FIRST_WORDS;
        req_first_q <= '0;
        req_hold_q  <= (kind[fetch_idx] == KIND_MEMORY);
        req_slot_q  <= free_idx;
      end
    end
  end

  assign desc_req_o       = req_valid_q;
  assign desc_req_part_o  = req_part_q;
  assign desc_req_addr_o  = req_addr_q;
  assign desc_req_len_o   = req_len_q;
  assign desc_req_first_o = req_first_q;
  assign desc_req_hold_o  = req_hold_q;

  // ===========================================================================
  // Beat lookup
  // ===========================================================================

  logic [NUM_SLOTS-1:0] beat_hit;
  logic [   SLOT_W-1:0] beat_slot;
  logic                 beat_memory;

  always_comb begin
    beat_hit  = '0;
    beat_slot = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state_q[s] == SLOT_FETCH && slot_part_q[s] == desc_part_i) begin
        beat_hit[s] = desc_valid_i;
        beat_slot   = SLOT_W'(s);
      end
    end
  end

  assign beat_memory = slot_memory_q[beat_slot];

  // ===========================================================================
  // Word rules
  // ===========================================================================

  logic                   beat_bad;
  logic [           21:0] beat_seed_words;
  logic [            8:0] beat_mask_beats;
  logic [           21:0] beat_exp_words;
  logic [ AXI_ADDR_W-1:0] beat_seed_addr;
  logic [ AXI_ADDR_W-1:0] beat_mask_addr;
  logic [ AXI_ADDR_W-1:0] beat_exp_addr;
  logic                   beat_last;
  logic                   mem_bad;
  logic [MEM_COUNT_W-1:0] mem_count;
  logic [            3:0] mem_elements;
  logic [            1:0] mem_spare_rows;
  logic [            1:0] mem_spare_ios;
  logic [ MEM_ADDR_W-1:0] mem_row_mask;
  logic [MEM_WIDTH_W-1:0] mem_width;
  logic                   mem_in_length;
  logic                   mem_last;
  logic                   mem_fail;
  logic                   mem_store;
  logic                   mem_first_pass;

  lhs_sess_rules u_rules (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .word_i      (desc_word_i),
    .index_i     (desc_index_i),
    .mode_i      (slot_mode_q[beat_slot]),
    .launch_i    (slot_launch_q[beat_slot]),
    .word0_i     (slot_word_q[beat_slot][0]),
    .elements_i  (slot_elements_q[beat_slot]),
    .spare_rows_i(slot_spare_rows_q[beat_slot]),
    .spare_ios_i (slot_spare_ios_q[beat_slot]),
    .row_mask_i  (slot_row_mask_q[beat_slot]),
    .width_i     (slot_width_q[beat_slot]),
    .logic_bad_o (beat_bad),
    .seed_words_o(beat_seed_words),
    .mask_beats_o(beat_mask_beats),
    .exp_words_o (beat_exp_words),
    .seed_addr_o (beat_seed_addr),
    .mask_addr_o (beat_mask_addr),
    .exp_addr_o  (beat_exp_addr),
    .mem_bad_o   (mem_bad),
    .count_o     (mem_count),
    .elements_o  (mem_elements),
    .spare_rows_o(mem_spare_rows),
    .spare_ios_o (mem_spare_ios),
    .row_mask_o  (mem_row_mask),
    .width_o     (mem_width)
  );

  assign beat_last = (desc_index_i == DESC_IDX_W'(DESC_WORDS - 1));

  // Word 0 sets the length. Words of the first read past the length are
  // ignored, with their response.
  always_comb begin
    mem_in_length = (desc_index_i == '0) || (desc_index_i < slot_total[beat_slot]);
    if (desc_index_i == '0) begin
      mem_last = 1'b0;
    end else if (slot_count_q[beat_slot] <= MEM_COUNT_W'(2)) begin
      mem_last = (desc_index_i == FIRST_WORDS - DESC_IDX_W'(1));
    end else begin
      mem_last = (desc_index_i == slot_total[beat_slot] - DESC_IDX_W'(1));
    end
  end

  assign mem_fail = beat_memory && slot_live[beat_slot] && mem_in_length && (desc_err_i || mem_bad);
  assign mem_store      = beat_memory && slot_live[beat_slot] && mem_in_length
                       && !desc_err_i && !mem_bad;
  assign mem_first_pass = mem_store && (desc_index_i == '0);

  // Room for the next held word, counting the one given in this cycle. The
  // row state is read per partition here, not through slot_live, because the
  // room feeds the buffer's pick in the same cycle and the slot's partition
  // select would sit in front of it.
  logic [NUM_SLOTS-1:0]                 slot_holding;
  logic [NUM_SLOTS-1:0]                 slot_full;
  logic [NUM_SLOTS-1:0][DESC_IDX_W-1:0] slot_fill;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_fill[s] = slot_stored_q[s] - slot_push_idx_q[s];
      slot_holding[s] = (slot_state_q[s] == SLOT_FETCH) && slot_memory_q[s] && !slot_bad_q[s]
                     && !slot_err_q[s];
      slot_full[s] = beat_hit[s] ? (slot_fill[s] + DESC_IDX_W'(1) >= DESC_IDX_W'(RING_WORDS))
                                 : (slot_fill[s] >= DESC_IDX_W'(RING_WORDS));
    end
    for (int p = 0; p < NUM_PART; p++) begin
      desc_room_o[p] = 1'b1;
      if (row_admitted_i[p] || row_starting_i[p]) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (slot_holding[s] && slot_full[s] && (slot_part_q[s] == PART_W'(p))) begin
            desc_room_o[p] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Check result
  // ===========================================================================

  logic              done_valid_q;
  logic [SLOT_W-1:0] done_slot_q;
  logic [PART_W-1:0] done_part_q;
  logic              done_live;
  logic              done_ok;
  logic              done_memory;

  // A memory descriptor gives its verdict when word 0 passes, and again only
  // if a later word fails.
  assign done_memory = slot_memory_q[done_slot_q];
  assign done_live   = done_valid_q
                    && (row_admitted[done_part_q] || (done_memory && row_starting[done_part_q]));
  assign done_ok = !slot_bad_q[done_slot_q] && !slot_err_q[done_slot_q];

  always_comb begin
    chk_done_o = '0;
    if (done_live) begin
      chk_done_o[done_part_q] = 1'b1;
    end
  end

  assign chk_ok_o         = done_ok;
  assign chk_err_o        = slot_err_q[done_slot_q];
  assign chk_mask_beats_o = slot_mask_beats_q[done_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_slot_q  <= '0;
      done_part_q  <= '0;
    end else begin
      done_valid_q <= (beat_hit != '0) && (beat_memory ? (mem_fail || mem_first_pass) : beat_last);
      done_slot_q  <= beat_slot;
      done_part_q  <= desc_part_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_start_o      <= 1'b0;
      stream_part_o       <= '0;
      stream_tag_o        <= '0;
      stream_seed_addr_o  <= '0;
      stream_seed_words_o <= '0;
      stream_mask_addr_o  <= '0;
      stream_mask_beats_o <= '0;
      stream_exp_addr_o   <= '0;
      stream_exp_words_o  <= '0;
    end else begin
      stream_start_o <= done_live && done_ok && !done_memory;
      if (done_live && done_ok) begin
        stream_part_o       <= done_part_q;
        stream_tag_o        <= tag[done_part_q];
        stream_seed_addr_o  <= slot_seed_addr_q[done_slot_q];
        stream_seed_words_o <= slot_seed_words_q[done_slot_q];
        stream_mask_addr_o  <= slot_mask_addr_q[done_slot_q];
        stream_mask_beats_o <= slot_mask_beats_q[done_slot_q];
        stream_exp_addr_o   <= slot_exp_addr_q[done_slot_q];
        stream_exp_words_o  <= slot_exp_words_q[done_slot_q];
      end
    end
  end

  // ===========================================================================
  // Configuration push
  // ===========================================================================

  logic [ NUM_SLOTS-1:0]       push_req;
  logic [ NUM_SLOTS-1:0]       push_grant;
  logic [    SLOT_W-1:0]       push_idx;
  logic                        push_valid;
  logic [DESC_IDX_W-1:0]       push_word;
  logic [   ENTRY_W-1:0]       push_entry;
  logic [ENTRY_SPAN-1:0][63:0] push_words;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_memory_q[s]) begin
        push_req[s] = (slot_state_q[s] == SLOT_FETCH) && (slot_stored_q[s] != slot_push_idx_q[s])
                   && row_starting[slot_part_q[s]] && cfg_ready[slot_part_q[s]];
      end else begin
        push_req[s] = (slot_state_q[s] == SLOT_PUSH) && row_starting[slot_part_q[s]]
                   && cfg_ready[slot_part_q[s]];
      end
    end
  end

  lhs_sess_arb #(
    .N    (NUM_SLOTS),
    .IDX_W(SLOT_W)
  ) u_push_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (push_req),
    .take_i (push_valid),
    .valid_o(push_valid),
    .grant_o(push_grant),
    .index_o(push_idx)
  );

  always_comb begin
    cfg_valid_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (push_grant[s]) begin
        cfg_valid_o[slot_part_q[s]] = 1'b1;
      end
    end
  end

  // The word index of a finished logic slot stays at CONFIG_WORDS, and the
  // arbiter points at slot 0 while idle, so the copy reads zero past the last
  // word. A memory slot reads its ring.
  assign push_word = slot_push_idx_q[push_idx];
  assign push_entry = slot_memory_q[push_idx] ? ENTRY_W'(push_word[RING_W-1:0])
                                              : ENTRY_W'(push_word);
  assign push_words = (ENTRY_SPAN * 64)'(slot_word_q[push_idx]);
  assign cfg_word_o = push_words[push_entry];
  assign cfg_last_o = slot_memory_q[push_idx] ? (push_word == slot_total[push_idx] - DESC_IDX_W'(1))
                                              : (push_word == DESC_IDX_W'(CONFIG_WORDS - 1));

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q      <= '{default: SLOT_FREE};
      slot_accepted_q   <= '0;
      slot_memory_q     <= '0;
      slot_more_q       <= '0;
      slot_received_q   <= '0;
      slot_part_q       <= '0;
      slot_mode_q       <= '{default: TOGGLE_PLAIN};
      slot_launch_q     <= '{default: LAUNCH_LOC};
      slot_bad_q        <= '0;
      slot_err_q        <= '0;
      slot_push_idx_q   <= '0;
      slot_stored_q     <= '0;
      slot_seed_words_q <= '0;
      slot_mask_beats_q <= '0;
      slot_exp_words_q  <= '0;
      slot_seed_addr_q  <= '0;
      slot_mask_addr_q  <= '0;
      slot_exp_addr_q   <= '0;
      slot_count_q      <= '0;
      slot_elements_q   <= '0;
      slot_spare_rows_q <= '0;
      slot_spare_ios_q  <= '0;
      slot_row_mask_q   <= '0;
      slot_width_q      <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (req_valid_q && desc_req_ready_i && req_slot_q == SLOT_W'(s)) begin
          slot_accepted_q[s] <= 1'b1;
        end
        if (push_valid && push_idx == SLOT_W'(s)) begin
          slot_push_idx_q[s] <= slot_push_idx_q[s] + DESC_IDX_W'(1);
        end

        unique case (slot_state_q[s])
          SLOT_FREE: begin
            if (issue && free_idx == SLOT_W'(s)) begin
              slot_state_q[s]      <= SLOT_FETCH;
              slot_accepted_q[s]   <= 1'b0;
              slot_memory_q[s]     <= (kind[fetch_idx] == KIND_MEMORY);
              slot_more_q[s]       <= 1'b0;
              slot_received_q[s]   <= 1'b0;
              slot_part_q[s]       <= fetch_idx;
              slot_mode_q[s]       <= mode[fetch_idx];
              slot_launch_q[s]     <= launch[fetch_idx];
              slot_bad_q[s]        <= 1'b0;
              slot_err_q[s]        <= 1'b0;
              slot_push_idx_q[s]   <= '0;
              slot_stored_q[s]     <= '0;
              slot_count_q[s]      <= '0;
              slot_mask_beats_q[s] <= '0;
            end
          end

          SLOT_FETCH: begin
            if (issue_more && more_idx == SLOT_W'(s)) begin
              slot_more_q[s]     <= 1'b0;
              slot_accepted_q[s] <= 1'b0;
            end else if (!slot_live[s]) begin
              slot_more_q[s] <= 1'b0;
            end

            if (beat_hit[s] && slot_memory_q[s]) begin
              // Memory descriptor: each word is checked and, once it has
              // passed, kept in the ring until it is pushed.
              slot_bad_q[s] <= slot_bad_q[s] || (mem_fail && !desc_err_i);
              slot_err_q[s] <= slot_err_q[s] || (mem_fail && desc_err_i);
              if (mem_store) begin
                slot_stored_q[s] <= slot_stored_q[s] + DESC_IDX_W'(1);
              end
              if (mem_first_pass) begin
                slot_count_q[s]    <= mem_count;
                slot_elements_q[s] <= mem_elements;
                slot_more_q[s]     <= (mem_count > MEM_COUNT_W'(2));
              end
              if (mem_store && (desc_index_i >= ENTRY_START) && !desc_index_i[0]) begin
                slot_spare_rows_q[s] <= mem_spare_rows;
                slot_spare_ios_q[s]  <= mem_spare_ios;
                slot_row_mask_q[s]   <= mem_row_mask;
                slot_width_q[s]      <= mem_width;
              end
              if (mem_last) begin
                slot_received_q[s] <= 1'b1;
              end
            end else if (beat_hit[s]) begin
              slot_bad_q[s] <= slot_bad_q[s] || beat_bad;
              slot_err_q[s] <= slot_err_q[s] || desc_err_i;
              if (desc_index_i == '0) begin
                slot_seed_words_q[s] <= beat_seed_words;
                slot_mask_beats_q[s] <= beat_mask_beats;
                slot_exp_words_q[s]  <= beat_exp_words;
              end
              if (desc_index_i == DESC_IDX_W'(5)) begin
                slot_seed_addr_q[s] <= beat_seed_addr;
                slot_mask_addr_q[s] <= beat_mask_addr;
              end
              if (desc_index_i == DESC_IDX_W'(6)) begin
                slot_exp_addr_q[s] <= beat_exp_addr;
              end
              if (beat_last) begin
                slot_state_q[s] <= SLOT_CHECK;
              end
            end

            if (slot_memory_q[s] && slot_received_q[s]
                && (slot_push_idx_q[s] == slot_total[s])) begin
              slot_state_q[s] <= SLOT_FREE;
            end else if (!beat_hit[s] && slot_accepted_q[s] && !slot_more_q[s]
                         && !(slot_memory_q[s] ? slot_live[s] : row_admitted[slot_part_q[s]])
                         && reads_idle[slot_part_q[s]]) begin
              // The session ended and its descriptor read was dropped.
              slot_state_q[s] <= SLOT_FREE;
            end
          end

          SLOT_CHECK: begin
            slot_state_q[s] <= (done_live && done_ok && done_slot_q == SLOT_W'(s)) ? SLOT_PUSH : SLOT_FREE;
          end

          default: begin
            if (!row_starting[slot_part_q[s]]) begin
              slot_state_q[s] <= SLOT_FREE;
            end else if (push_valid && push_idx == SLOT_W'(s)
                         && slot_push_idx_q[s] == DESC_IDX_W'(CONFIG_WORDS - 1)) begin
              slot_state_q[s] <= SLOT_FREE;
            end
          end
        endcase
      end
    end
  end

  // Configuration words carry no control state and are not reset.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (beat_hit[s] && slot_memory_q[s] && mem_store) begin
        slot_word_q[s][desc_index_i[RING_W-1:0]] <= desc_word_i;
      end else if (beat_hit[s] && !slot_memory_q[s] && desc_index_i < DESC_IDX_W'(CONFIG_WORDS)) begin
        slot_word_q[s][desc_index_i[2:0]] <= desc_word_i;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_desc_req_stable, (desc_req_o && !desc_req_ready_i) |=> (desc_req_o && $stable
                                 (desc_req_part_o) && $stable(desc_req_addr_o)), clk_i, rst_ni)
  `LHS_ASSERT(a_beat_has_slot, desc_valid_i |-> $onehot(beat_hit), clk_i, rst_ni)
  `LHS_ASSERT(a_check_follows_last,
              (done_valid_q && !done_memory) |-> (slot_state_q[done_slot_q] == SLOT_CHECK), clk_i,
              rst_ni)
  `LHS_ASSERT(a_done_part_range, done_valid_q |-> (done_part_q < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_logic_index, (desc_valid_i && !beat_memory) |-> (desc_index_i < FIRST_WORDS),
              clk_i, rst_ni)

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_range
    `LHS_ASSERT(a_slot_part_range, slot_part_q[s] < PART_W'(NUM_PART), clk_i, rst_ni)
    `LHS_ASSERT(a_push_word_range,
                (slot_state_q[s] == SLOT_PUSH) |-> (slot_push_idx_q[s] < DESC_IDX_W'(CONFIG_WORDS)),
                clk_i, rst_ni)
    `LHS_ASSERT(
        a_ring_bound,
        slot_memory_q[s] |-> (slot_stored_q[s] - slot_push_idx_q[s] <= DESC_IDX_W'(RING_WORDS)),
        clk_i, rst_ni)
    `LHS_ASSERT(
        a_memory_in_order,
        (beat_hit[s] && slot_memory_q[s] && mem_store) |-> (desc_index_i == slot_stored_q[s]),
        clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  logic slot_shared;

  always_comb begin
    slot_shared = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int t = s + 1; t < NUM_SLOTS; t++) begin
        if (slot_state_q[s] != SLOT_FREE && slot_state_q[t] != SLOT_FREE
            && slot_part_q[s] == slot_part_q[t]) begin
          slot_shared = 1'b1;
        end
      end
    end
  end

  `LHS_ASSERT(a_one_slot_per_part, !slot_shared, clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// lhs_eng_conf.sv
// Engine session configuration from CONFIG words
// =============================================================================

`include "lhs_assert.svh"

module lhs_eng_conf
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Message in the receive register
  input logic             config_i,
  input logic             start_i,
  input logic             abort_i,
  input logic [TAG_W-1:0] tag_i,
  input logic [     63:0] payload_i,

  // Session state
  input logic live_i,
  input logic link_fall_i,
  input logic session_end_i,

  // Configuration held
  output lhs_eng_cfg_t               cfg_o,
  output lhs_mbist_cfg_t             mbist_cfg_o,
  output sess_kind_e                 kind_o,
  output logic           [TAG_W-1:0] tag_o,
  output logic                       busy_o,
  output logic                       done_o,
  output logic                       tag_ok_o,
  output logic                       renew_o,
  output logic                       load_next_o,
  output logic                       start_ok_o,

  // Memory BIST unit
  output logic        mbist_load_o,
  output logic        entry_wr_valid_o,
  output logic [63:0] entry_wr_data_o,
  output logic        mbist_open_o
);

  // ===========================================================================
  // Word count
  // ===========================================================================

  localparam int unsigned WORD_W = 7;
  localparam logic [WORD_W-1:0] MEM_FIRST_ENTRY = WORD_W'(MDESC_HEADER_WORDS);
  localparam logic [WORD_W-1:0] MEM_WORDS_MAX = WORD_W'(MDESC_MAX_WORDS);

  sess_kind_e              kind_q;
  logic       [ TAG_W-1:0] tag_q;
  logic       [WORD_W-1:0] words_q;
  logic       [WORD_W-1:0] length_q;
  logic                    active_q;
  logic                    done;
  logic                    renew;
  logic                    write;
  logic                    clear;
  logic                    abort_config;
  logic                    mem_word0;
  logic       [WORD_W-1:0] mem_length;
  mdesc_w0_t               mem_w0;
  start_msg_t              start_msg;

  assign mem_w0 = mdesc_w0_t'(payload_i);
  assign start_msg = start_msg_t'(payload_i);
  assign mem_word0 = (mem_w0.magic == MDESC_MAGIC);
  assign mem_length = MEM_FIRST_ENTRY + WORD_W'({mem_w0.count, 1'b0});

  assign done = (words_q == length_q);
  assign renew = done || !active_q || (tag_i != tag_q);
  assign tag_ok_o = active_q && (tag_i == tag_q);

  // An ABORT for a session that has its configuration but no START
  assign abort_config = abort_i && !live_i && tag_ok_o;

  // A configuration word never meets a session end, which comes only with a
  // live session, nor an ABORT. The fields therefore load on the word alone,
  // which keeps the report handshake off their enables.
  assign write = config_i && !live_i && !link_fall_i;
  assign clear = link_fall_i || session_end_i || abort_config;

  assign load_next_o  = write && !clear && !renew && (kind_q == KIND_LOGIC)
                     && (words_q == WORD_W'(CONFIG_WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q   <= KIND_LOGIC;
      tag_q    <= '0;
      words_q  <= '0;
      length_q <= WORD_W'(CONFIG_WORDS);
      active_q <= 1'b0;
    end else begin
      if (clear) begin
        active_q <= 1'b0;
        words_q  <= '0;
      end else if (write) begin
        if (renew) begin
          kind_q   <= mem_word0 ? KIND_MEMORY : KIND_LOGIC;
          tag_q    <= tag_i;
          active_q <= 1'b1;
          words_q  <= WORD_W'(1);
          length_q <= mem_word0 ? mem_length : WORD_W'(CONFIG_WORDS);
        end else begin
          words_q <= words_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Logic session fields
  // ===========================================================================

  lhs_eng_cfg_t cfg_q;
  logic         logic_word;
  logic         los_refused;
  desc_w0_t     word0;
  desc_w1_t     word1;
  desc_w3_t     word3;

  assign word0      = desc_w0_t'(payload_i);
  assign word1      = desc_w1_t'(payload_i);
  assign word3      = desc_w3_t'(payload_i);
  assign logic_word = write && !renew && (kind_q == KIND_LOGIC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      if (write && renew && !mem_word0) begin
        cfg_q.pattern_count <= word0.pattern_count;
        cfg_q.chain_len     <= word0.chain_len;
        cfg_q.window_exp    <= word0.window_exp;
        cfg_q.flush         <= word0.flush;
        cfg_q.reseed        <= word0.reseed;
        cfg_q.mask_mode     <= word0.mask_mode;
        cfg_q.mask_count    <= word0.mask_count;
      end else if (logic_word) begin
        unique case (words_q)
          WORD_W'(1): begin
            cfg_q.dead_before <= word1.dead_before;
            cfg_q.dead_after  <= word1.dead_after;
            cfg_q.order       <= word1.order;
          end
          WORD_W'(2): cfg_q.prpg_seed <= payload_i;
          WORD_W'(3): cfg_q.weight_seed <= word3.weight_seed;
          default:    cfg_q.mask_seed <= payload_i;
        endcase
      end

      // The toggle mode and the launch kind come with START. A memory START
      // leaves the launch kind at LOC, whatever its payload.
      if (start_i && start_ok_o && (kind_q == KIND_LOGIC)) begin
        cfg_q.mode <= start_msg.mode;
      end
      if (start_i && start_ok_o) begin
        cfg_q.launch <= (kind_q == KIND_LOGIC) ? start_msg.launch : LAUNCH_LOC;
      end
    end
  end

  // ===========================================================================
  // Memory session fields
  // ===========================================================================

  lhs_mbist_cfg_t mbist_cfg_q;
  logic           mem_word;
  logic           mbist_load_q;
  logic           mbist_open_q;
  mdesc_march_t   march;

  assign march    = mdesc_march_t'(payload_i);
  assign mem_word = write && !renew && (kind_q == KIND_MEMORY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mbist_cfg_q <= '0;
    end else begin
      if (write && renew && mem_word0) begin
        mbist_cfg_q.count       <= mem_w0.count;
        mbist_cfg_q.repair      <= mem_w0.repair;
        mbist_cfg_q.order       <= mem_w0.order;
        mbist_cfg_q.backgrounds <= mem_w0.backgrounds;
        mbist_cfg_q.elements    <= mem_w0.elements;
      end else if (mem_word && (words_q == WORD_W'(1))) begin
        mbist_cfg_q.elem[3:0] <= march.elem;
      end else if (mem_word && (words_q == WORD_W'(2))) begin
        mbist_cfg_q.elem[7:4] <= march.elem;
      end
    end
  end

  // The unit is loaded in the cycle after word 0, so that the datapath clock
  // gate, opened by that word, passes the load. Its results may be sent from
  // the load until the link falls or another configuration begins. The load
  // opens them only at its own edge, because results left over from a session
  // cut off by the link are still offered until the unit takes the load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mbist_load_q <= 1'b0;
      mbist_open_q <= 1'b0;
    end else begin
      mbist_load_q <= write && renew && mem_word0;
      if (link_fall_i || (write && renew)) begin
        mbist_open_q <= 1'b0;
      end else if (mbist_load_q) begin
        mbist_open_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cfg_o = cfg_q;
  assign mbist_cfg_o = mbist_cfg_q;
  assign kind_o = kind_q;
  assign tag_o = tag_q;
  assign busy_o = active_q || write;
  assign done_o = done;
  assign renew_o = write && renew;

  // A LOS START for a HALF_FULL configuration is refused like a mismatch
  assign los_refused = (start_msg.launch == LAUNCH_LOS) && (kind_q == KIND_LOGIC)
                    && (cfg_q.order == CAPTURE_HALF_FULL);

  assign start_ok_o       = active_q && done && (tag_i == tag_q) && !live_i
                         && (start_msg.kind == kind_q) && !los_refused;

  assign mbist_load_o = mbist_load_q;
  assign entry_wr_valid_o = mem_word && (words_q >= MEM_FIRST_ENTRY) && (words_q < MEM_WORDS_MAX);
  assign entry_wr_data_o = payload_i;
  assign mbist_open_o = mbist_open_q;

  // Reserved descriptor fields
  logic unused_fields;

  assign unused_fields = ^{word0.magic, word1.reserved, word3.reserved, mem_w0.reserved,
                           mem_w0.reserved_b, mem_w0.reserved_c, start_msg.reserved,
                           start_msg.target_div};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_write_alone, !(write && clear), clk_i, rst_ni)
  `LHS_ASSERT(a_words_bounded, words_q <= length_q, clk_i, rst_ni)
  `LHS_ASSERT(a_load_alone, !(load_next_o && mbist_load_q), clk_i, rst_ni)
  `LHS_ASSERT(a_entry_after_load, entry_wr_valid_o |-> mbist_open_q && !mbist_load_q, clk_i, rst_ni)
  `LHS_ASSERT(a_open_after_load, $rose(mbist_open_q) |-> $past(mbist_load_q), clk_i, rst_ni)
  `LHS_ASSERT(a_start_kind, start_i && start_ok_o |-> active_q && done, clk_i, rst_ni)
  `LHS_ASSERT(a_launch_stable, live_i && $past(live_i) |-> $stable(cfg_q.launch), clk_i, rst_ni)

endmodule

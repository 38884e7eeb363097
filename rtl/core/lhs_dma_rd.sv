// =============================================================================
// lhs_dma_rd.sv
// Read request arbitration, slot allocation and AR channel
// =============================================================================

`include "lhs_assert.svh"

module lhs_dma_rd
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Descriptor requests
  input  logic                  desc_req_i,
  input  logic [    PART_W-1:0] desc_req_part_i,
  input  logic [AXI_ADDR_W-1:0] desc_req_addr_i,
  input  logic [DESC_IDX_W-1:0] desc_req_len_i,
  input  logic [DESC_IDX_W-1:0] desc_req_first_i,
  input  logic                  desc_req_hold_i,
  output logic                  desc_req_ready_o,

  // Session streams
  input logic                    stream_start_i,
  input logic [      PART_W-1:0] stream_part_i,
  input logic [       TAG_W-1:0] stream_tag_i,
  input logic [  AXI_ADDR_W-1:0] stream_seed_addr_i,
  input logic [     WORDS_W-1:0] stream_seed_words_i,
  input logic [  AXI_ADDR_W-1:0] stream_mask_addr_i,
  input logic [MASK_BEATS_W-1:0] stream_mask_beats_i,
  input logic [  AXI_ADDR_W-1:0] stream_exp_addr_i,
  input logic [     WORDS_W-1:0] stream_exp_words_i,
  input logic                    stream_stop_i,
  input logic [      PART_W-1:0] stream_stop_part_i,

  // Credits
  input logic              seed_credit_i,
  input logic              exp_credit_i,
  input logic [PART_W-1:0] credit_part_i,
  input logic [      15:0] credit_count_i,

  // Read errors from the buffer, one bit per partition
  input logic [NUM_PART-1:0] fail_i,

  // Slot allocation
  input  logic      [NUM_SLOTS-1:0] slot_free_i,
  output logic                      alloc_o,
  output logic      [   SLOT_W-1:0] alloc_slot_o,
  output dma_slot_t                 alloc_info_o,

  // AXI4 read address
  output logic [  AXI_ID_W-1:0] axi_arid_o,
  output logic [AXI_ADDR_W-1:0] axi_araddr_o,
  output logic [           7:0] axi_arlen_o,
  output logic [           2:0] axi_arsize_o,
  output logic [           1:0] axi_arburst_o,
  output logic [           3:0] axi_arcache_o,
  output logic [           2:0] axi_arprot_o,
  output logic                  axi_arvalid_o,
  input  logic                  axi_arready_i,

  // Status
  output logic                desc_pending_o,
  output logic [  PART_W-1:0] desc_pending_part_o,
  output logic [NUM_PART-1:0] active_o,
  output logic [NUM_PART-1:0] mask_open_o
);

  // ===========================================================================
  // Descriptor request register
  // ===========================================================================

  localparam logic [LEN_W-1:0] MAX_LEN = LEN_W'(AXI_MAX_BURST);

  // Beats left before the next 4 KB boundary, capped at one full burst
  function automatic logic [LEN_W-1:0] page_len(input logic [11:3] word);
    return (word[11:7] == 5'b11111) ? (MAX_LEN - LEN_W'(word[6:3])) : MAX_LEN;
  endfunction

  // A request of more words than one burst takes is issued as several reads,
  // in address order, each up to the next 4 KB boundary or 16 beats.
  logic                  desc_valid_q;
  logic [    PART_W-1:0] desc_part_q;
  logic [AXI_ADDR_W-1:0] desc_addr_q;
  logic [DESC_IDX_W-1:0] desc_left_q;
  logic [DESC_IDX_W-1:0] desc_first_q;
  logic                  desc_hold_q;
  logic [     LEN_W-1:0] desc_left_len;
  logic [     LEN_W-1:0] desc_page_len;
  logic [     LEN_W-1:0] desc_len;
  logic                  desc_last;
  logic                  desc_cancel;
  logic                  issue_desc;

  assign desc_left_len = (desc_left_q >= DESC_IDX_W'(AXI_MAX_BURST)) ? MAX_LEN
                                                                      : LEN_W'(desc_left_q);
  assign desc_page_len = page_len(desc_addr_q[11:3]);
  assign desc_len = (desc_left_len < desc_page_len) ? desc_left_len : desc_page_len;
  assign desc_last = (DESC_IDX_W'(desc_len) == desc_left_q);

  assign desc_req_ready_o = !desc_valid_q;
  assign desc_cancel = stream_stop_i && (stream_stop_part_i == desc_part_q);
  assign desc_pending_o = desc_valid_q;
  assign desc_pending_part_o = desc_part_q;

  // Descriptors are 64-byte aligned
  logic unused_desc_addr_bits;
  assign unused_desc_addr_bits = ^desc_req_addr_i[5:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_part_q  <= '0;
      desc_addr_q  <= '0;
      desc_left_q  <= '0;
      desc_first_q <= '0;
      desc_hold_q  <= 1'b0;
    end else begin
      if (desc_req_i && desc_req_ready_o) begin
        desc_valid_q <= 1'b1;
        desc_part_q  <= desc_req_part_i;
        desc_addr_q  <= {desc_req_addr_i[AXI_ADDR_W-1:6], 6'b000000};
        desc_left_q  <= desc_req_len_i;
        desc_first_q <= desc_req_first_i;
        desc_hold_q  <= desc_req_hold_i;
      end else if (desc_valid_q && desc_cancel) begin
        desc_valid_q <= 1'b0;
      end else if (issue_desc) begin
        desc_valid_q <= !desc_last;
        desc_addr_q  <= desc_addr_q + AXI_ADDR_W'({desc_len, 3'b000});
        desc_left_q  <= desc_left_q - DESC_IDX_W'(desc_len);
        desc_first_q <= desc_first_q + DESC_IDX_W'(desc_len);
      end
    end
  end

  // ===========================================================================
  // Partition streams
  // ===========================================================================

  logic       [NUM_PART-1:0]            stream_ready;
  logic       [NUM_PART-1:0]            stream_issue;
  dma_burst_t [NUM_PART-1:0]            stream_burst;
  logic       [NUM_PART-1:0][TAG_W-1:0] stream_tag;

  for (genvar p = 0; p < NUM_PART; p++) begin : g_stream
    lhs_dma_stream u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (stream_start_i && (stream_part_i == PART_W'(p))),
      .tag_i         (stream_tag_i),
      .seed_addr_i   (stream_seed_addr_i),
      .seed_words_i  (stream_seed_words_i),
      .mask_addr_i   (stream_mask_addr_i),
      .mask_beats_i  (stream_mask_beats_i),
      .exp_addr_i    (stream_exp_addr_i),
      .exp_words_i   (stream_exp_words_i),
      .stop_i        (stream_stop_i && (stream_stop_part_i == PART_W'(p))),
      .fail_i        (fail_i[p]),
      .seed_credit_i (seed_credit_i && (credit_part_i == PART_W'(p))),
      .exp_credit_i  (exp_credit_i && (credit_part_i == PART_W'(p))),
      .credit_count_i(credit_count_i),
      .issue_i       (stream_issue[p]),
      .ready_o       (stream_ready[p]),
      .burst_o       (stream_burst[p]),
      .tag_o         (stream_tag[p]),
      .active_o      (active_o[p]),
      .mask_open_o   (mask_open_o[p])
    );
  end

  // ===========================================================================
  // Free slot and round-robin grant
  // ===========================================================================

  logic              slot_any;
  logic [SLOT_W-1:0] slot_pick;
  logic              can_issue;

  always_comb begin
    slot_any  = |slot_free_i;
    slot_pick = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_free_i[s]) begin
        slot_pick = SLOT_W'(s);
      end
    end
  end

  logic                ar_valid_q;
  logic [NUM_PART-1:0] after_last_q;
  logic [NUM_PART-1:0] after_grant;
  logic [NUM_PART-1:0] req_high;
  logic [NUM_PART-1:0] req_pick;
  logic [NUM_PART-1:0] grant_onehot;
  logic [  PART_W-1:0] grant_part;
  logic                grant_any;
  logic                issue_stream;

  assign can_issue  = !ar_valid_q && slot_any;

  // A stop that meets the issue of its partition's descriptor is handled by
  // the buffer, which allocates the slot already dropped.
  assign issue_desc = can_issue && desc_valid_q;

  // Requests after the last grant win, then wrap to the lowest index. The
  // partitions after the last grant are kept as a registered mask, so the
  // arbitration does not start behind a compare with the last grant.
  always_comb begin
    req_high     = stream_ready & after_last_q;
    req_pick     = (req_high != '0) ? req_high : stream_ready;
    grant_onehot = req_pick & (~req_pick + NUM_PART'(1));
    grant_any    = (stream_ready != '0);
    grant_part   = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (grant_onehot[p]) begin
        grant_part = grant_part | PART_W'(p);
      end
    end
  end

  assign issue_stream = can_issue && !desc_valid_q && grant_any;
  assign stream_issue = issue_stream ? grant_onehot : '0;

  // Partitions above the one granted
  always_comb begin
    logic below;
    below = 1'b0;
    for (int p = 0; p < NUM_PART; p++) begin
      after_grant[p] = below;
      below          = below || grant_onehot[p];
    end
  end

  // After reset the last grant counts as the highest partition, so none is after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= '0;
    end else if (issue_stream) begin
      after_last_q <= after_grant;
    end
  end

  // ===========================================================================
  // Granted burst
  // ===========================================================================

  dma_burst_t             grant_burst;
  logic       [TAG_W-1:0] grant_tag;

  always_comb begin
    grant_burst = '0;
    grant_tag   = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (grant_onehot[p]) begin
        grant_burst = grant_burst | stream_burst[p];
        grant_tag   = grant_tag | stream_tag[p];
      end
    end
  end

  assign alloc_o      = issue_desc || issue_stream;
  assign alloc_slot_o = slot_pick;

  always_comb begin
    if (issue_desc) begin
      alloc_info_o.part  = desc_part_q;
      alloc_info_o.tag   = '0;
      alloc_info_o.kind  = RD_DESC;
      alloc_info_o.len   = desc_len;
      alloc_info_o.hold  = desc_hold_q;
      alloc_info_o.first = desc_first_q;
    end else begin
      alloc_info_o.part  = grant_part;
      alloc_info_o.tag   = grant_tag;
      alloc_info_o.kind  = grant_burst.kind;
      alloc_info_o.len   = grant_burst.len;
      alloc_info_o.hold  = 1'b0;
      alloc_info_o.first = '0;
    end
  end

  // ===========================================================================
  // AR channel
  // ===========================================================================

  // A new address is loaded only into an empty register, which keeps
  // axi_arready_i out of the arbitration path. Every burst takes at least
  // two cycles of the R channel, so the bubble costs no bandwidth.
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [           7:0] ar_len_q;
  logic [    SLOT_W-1:0] ar_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      ar_id_q    <= '0;
    end else begin
      if (alloc_o) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= issue_desc ? desc_addr_q : grant_burst.addr;
        ar_len_q   <= 8'(alloc_info_o.len - LEN_W'(1));
        ar_id_q    <= slot_pick;
      end else if (axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign axi_arid_o    = AXI_ID_W'(ar_id_q);
  assign axi_araddr_o  = ar_addr_q;
  assign axi_arlen_o   = ar_len_q;
  assign axi_arsize_o  = AXI_SIZE_8B;
  assign axi_arburst_o = AXI_BURST_INCR;
  assign axi_arcache_o = AXI_CACHE_VALUE;
  assign axi_arprot_o  = AXI_PROT_VALUE;
  assign axi_arvalid_o = ar_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_alloc_free, !alloc_o || slot_free_i[alloc_slot_o], clk_i, rst_ni)
  `LHS_ASSERT(a_alloc_ar_empty, !alloc_o || !ar_valid_q, clk_i, rst_ni)
  `LHS_ASSERT(a_grant_onehot, $onehot0(stream_issue), clk_i, rst_ni)
  `LHS_ASSERT(a_ar_stable, (axi_arvalid_o && !axi_arready_i) |=> (axi_arvalid_o && $stable
                           (axi_araddr_o) && $stable(axi_arlen_o) && $stable(axi_arid_o)), clk_i,
              rst_ni)
  `LHS_ASSERT(a_ar_len, !axi_arvalid_o || (axi_arlen_o < 8'(AXI_MAX_BURST)), clk_i, rst_ni)
  `LHS_ASSERT(
      a_ar_page,
      !axi_arvalid_o || ((13'(axi_araddr_o[11:0]) + 13'({axi_arlen_o, 3'b000}) + 13'd8) <= 13'h1000),
      clk_i, rst_ni)
  `LHS_ASSERT(a_ar_slot_held, !axi_arvalid_o || !slot_free_i[axi_arid_o], clk_i, rst_ni)
  `LHS_ASSERT(a_desc_part, !desc_valid_q || (desc_part_q < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_desc_req_len, !desc_req_i || (desc_req_len_i != '0), clk_i, rst_ni)
  `LHS_ASSERT(a_desc_len, !desc_valid_q || (desc_len != '0), clk_i, rst_ni)

endmodule

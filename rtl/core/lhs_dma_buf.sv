// =============================================================================
// lhs_dma_buf.sv
// Central read buffer, R channel and data forwarding
// =============================================================================

`include "lhs_assert.svh"

module lhs_dma_buf
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Slot allocation
  input  logic                      alloc_i,
  input  logic      [   SLOT_W-1:0] alloc_slot_i,
  input  dma_slot_t                 alloc_info_i,
  output logic      [NUM_SLOTS-1:0] slot_valid_o,
  output dma_slot_t [NUM_SLOTS-1:0] slot_info_o,

  // AXI4 read data
  input  logic [  AXI_ID_W-1:0] axi_rid_i,
  input  logic [AXI_DATA_W-1:0] axi_rdata_i,
  input  logic [           1:0] axi_rresp_i,
  input  logic                  axi_rlast_i,
  input  logic                  axi_rvalid_i,
  output logic                  axi_rready_o,

  // Session end
  input logic              stream_stop_i,
  input logic [PART_W-1:0] stream_stop_part_i,

  // Descriptor words
  output logic                  desc_valid_o,
  output logic [    PART_W-1:0] desc_part_o,
  output logic [          63:0] desc_word_o,
  output logic [DESC_IDX_W-1:0] desc_index_o,
  output logic                  desc_err_o,
  input  logic [  NUM_PART-1:0] desc_room_i,

  // Stream words to the links
  output logic                    data_valid_o,
  output logic     [  PART_W-1:0] data_part_o,
  output lhs_msg_t                data_msg_o,
  input  logic     [NUM_PART-1:0] data_room_i,

  // Read errors
  output logic                read_err_o,
  output logic [  PART_W-1:0] read_err_part_o,
  output logic [NUM_PART-1:0] read_err_hot_o
);

  localparam int unsigned SLOT_BEATS = AXI_MAX_BURST;

  // ===========================================================================
  // R channel input register
  // ===========================================================================

  // The buffer always has room for every beat of every issued burst, so
  // RREADY is high from the first cycle after reset on.
  logic                  rready_q;
  logic                  r_valid_q;
  logic [    SLOT_W-1:0] r_slot_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic                  r_err_q;
  logic                  r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
      r_slot_q  <= '0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= axi_rvalid_i && rready_q;
      r_slot_q  <= axi_rid_i;
      r_err_q   <= axi_rresp_i[1];
      r_last_q  <= axi_rlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_data_q <= axi_rdata_i;
  end

  assign axi_rready_o = rready_q;

  // SLVERR and DECERR are handled alike, EXOKAY as OKAY
  logic unused_rresp_bit;
  assign unused_rresp_bit = axi_rresp_i[0];

  // ===========================================================================
  // Slot table
  // ===========================================================================

  logic      [ NUM_SLOTS-1:0]                valid_q;
  dma_slot_t [ NUM_SLOTS-1:0]                info_q;
  logic      [ NUM_SLOTS-1:0]                drop_q;
  logic      [ NUM_SLOTS-1:0]                err_seen_q;
  logic      [ NUM_SLOTS-1:0][    LEN_W-1:0] recv_q;
  logic      [ NUM_SLOTS-1:0][    LEN_W-1:0] rdptr_q;
  logic      [ NUM_SLOTS-1:0][NUM_SLOTS-1:0] older_q;

  // Beat storage is a flop array (4,096 bits) because it takes an R beat and
  // gives a forwarded word in the same cycle, which a single-port RAM cannot.
  logic      [AXI_DATA_W-1:0]                mem_q      [NUM_SLOTS] [SLOT_BEATS];
  logic      [SLOT_BEATS-1:0]                beat_err_q [NUM_SLOTS];

  assign slot_valid_o = valid_q;
  assign slot_info_o  = info_q;

  // ===========================================================================
  // Read errors and session stop
  // ===========================================================================

  logic                 err_evt;
  logic [   PART_W-1:0] err_part;
  logic [NUM_SLOTS-1:0] drop_set;
  logic                 alloc_drop;

  assign err_evt  = r_valid_q && r_err_q && valid_q[r_slot_q] && !drop_q[r_slot_q] &&
                    (info_q[r_slot_q].kind != RD_DESC);
  assign err_part = info_q[r_slot_q].part;

  // An error or stop drops every slot of that partition, including one
  // allocated in the same cycle.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      drop_set[s] = valid_q[s] &&
                    ((stream_stop_i && (info_q[s].part == stream_stop_part_i)) ||
                     (err_evt && (info_q[s].part == err_part)));
    end
  end

  assign alloc_drop = (stream_stop_i && (alloc_info_i.part == stream_stop_part_i)) ||
                      (err_evt && (alloc_info_i.part == err_part));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_err_o      <= 1'b0;
      read_err_part_o <= '0;
      read_err_hot_o  <= '0;
    end else begin
      read_err_o      <= err_evt;
      read_err_part_o <= err_part;
      for (int p = 0; p < NUM_PART; p++) begin
        read_err_hot_o[p] <= err_evt && (err_part == PART_W'(p));
      end
    end
  end

  // ===========================================================================
  // Forwarding selection
  // ===========================================================================

  logic                         out_valid_q;
  logic     [       SLOT_W-1:0] out_slot_q;
  logic     [        LEN_W-1:0] out_index_q;
  logic     [       PART_W-1:0] out_part_q;
  lhs_msg_t                     out_msg_q;
  logic                         present;
  logic                         accept;

  // Room indexed by every value of a partition field, so no index runs past
  // the end of data_room_i
  logic     [(1 << PART_W)-1:0] room_all;
  logic     [(1 << PART_W)-1:0] desc_room_all;

  assign room_all = {{((1 << PART_W) - NUM_PART) {1'b0}}, data_room_i};
  assign desc_room_all = {{((1 << PART_W) - NUM_PART) {1'b0}}, desc_room_i};

  // A presented word whose slot has moved on (it was not taken in the cycle
  // before) is withdrawn, so order holds without a combinational room path.
  assign present = out_valid_q && valid_q[out_slot_q] && !drop_q[out_slot_q] &&
                   (rdptr_q[out_slot_q] == out_index_q);
  assign accept = present && room_all[out_part_q];

  logic [NUM_SLOTS-1:0][LEN_W-1:0] next_ptr;
  logic [NUM_SLOTS-1:0]            oldest;
  logic [NUM_SLOTS-1:0]            elig_desc;
  logic [NUM_SLOTS-1:0]            elig_data;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      next_ptr[s] = rdptr_q[s] + LEN_W'(present && (out_slot_q == SLOT_W'(s)));
      oldest[s]   = 1'b1;
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if ((j != s) && valid_q[j] && older_q[j][s] && (info_q[j].part == info_q[s].part)) begin
          oldest[s] = 1'b0;
        end
      end
      elig_desc[s] = valid_q[s] && !drop_q[s] && (info_q[s].kind == RD_DESC) && oldest[s] &&
                     (recv_q[s] > rdptr_q[s]) && (!info_q[s].hold || desc_room_all[info_q[s].part]);
      elig_data[s] = valid_q[s] && !drop_q[s] && (info_q[s].kind != RD_DESC) && oldest[s] &&
                     (recv_q[s] > next_ptr[s]) && room_all[info_q[s].part];
    end
  end

  logic [SLOT_W-1:0] last_pick_q;
  logic [SLOT_W-1:0] pick;
  logic              pick_desc;
  logic              pick_data;
  logic [ LEN_W-1:0] pick_ptr;

  always_comb begin
    pick      = '0;
    pick_desc = |elig_desc;
    pick_data = !pick_desc && (|elig_data);
    if (pick_desc) begin
      for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
        if (elig_desc[s]) begin
          pick = SLOT_W'(s);
        end
      end
    end else begin
      // Round robin: first eligible slot after the last one picked
      for (int k = NUM_SLOTS; k >= 1; k--) begin
        if (elig_data[SLOT_W'(last_pick_q+SLOT_W'(k))]) begin
          pick = last_pick_q + SLOT_W'(k);
        end
      end
    end
    pick_ptr = pick_desc ? rdptr_q[pick] : next_ptr[pick];
  end

  logic [AXI_DATA_W-1:0] pick_word;
  logic                  pick_err;

  assign pick_word = mem_q[pick][pick_ptr[BEAT_W-1:0]];
  assign pick_err  = beat_err_q[pick][pick_ptr[BEAT_W-1:0]];

  logic [3:0] pick_kind;

  always_comb begin
    case (info_q[pick].kind)
      RD_MASK: pick_kind = 4'(DN_MASK);
      RD_SEED: pick_kind = 4'(DN_SEED);
      default: pick_kind = 4'(DN_EXPECTED);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q  <= '0;
      out_valid_q  <= 1'b0;
      out_slot_q   <= '0;
      out_index_q  <= '0;
      out_part_q   <= '0;
      out_msg_q    <= '0;
      desc_valid_o <= 1'b0;
      desc_part_o  <= '0;
      desc_word_o  <= '0;
      desc_index_o <= '0;
      desc_err_o   <= 1'b0;
    end else begin
      out_valid_q  <= pick_data;
      desc_valid_o <= pick_desc;
      if (pick_data) begin
        last_pick_q       <= pick;
        out_slot_q        <= pick;
        out_index_q       <= pick_ptr;
        out_part_q        <= info_q[pick].part;
        out_msg_q.kind    <= pick_kind;
        out_msg_q.tag     <= info_q[pick].tag;
        out_msg_q.payload <= pick_word;
      end
      if (pick_desc) begin
        desc_part_o  <= info_q[pick].part;
        desc_word_o  <= pick_err ? '0 : pick_word;
        desc_index_o <= info_q[pick].first + DESC_IDX_W'(pick_ptr);
        desc_err_o   <= pick_err;
      end
    end
  end

  assign data_valid_o = present;
  assign data_part_o  = out_part_q;
  assign data_msg_o   = out_msg_q;

  // ===========================================================================
  // Slot state update
  // ===========================================================================

  logic [NUM_SLOTS-1:0] release_slot;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      release_slot[s] = valid_q[s] &&
                        (drop_q[s] ? (recv_q[s] == info_q[s].len) : (rdptr_q[s] == info_q[s].len));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      info_q     <= '0;
      drop_q     <= '0;
      err_seen_q <= '0;
      recv_q     <= '0;
      rdptr_q    <= '0;
      older_q    <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc_i && (alloc_slot_i == SLOT_W'(s))) begin
          valid_q[s]    <= 1'b1;
          info_q[s]     <= alloc_info_i;
          drop_q[s]     <= alloc_drop;
          err_seen_q[s] <= 1'b0;
          recv_q[s]     <= '0;
          rdptr_q[s]    <= '0;
          for (int j = 0; j < NUM_SLOTS; j++) begin
            older_q[s][j] <= 1'b0;
            if (j != s) begin
              older_q[j][s] <= 1'b1;
            end
          end
        end else begin
          if (release_slot[s]) begin
            valid_q[s] <= 1'b0;
          end
          if (drop_set[s]) begin
            drop_q[s] <= 1'b1;
          end
          if (r_valid_q && (r_slot_q == SLOT_W'(s))) begin
            recv_q[s] <= recv_q[s] + LEN_W'(1);
            if (r_err_q) begin
              err_seen_q[s] <= 1'b1;
            end
          end
          if ((pick_desc && (pick == SLOT_W'(s))) || (accept && (out_slot_q == SLOT_W'(s)))) begin
            rdptr_q[s] <= rdptr_q[s] + LEN_W'(1);
          end
        end
      end
    end
  end

  // Beat storage, written only for a beat that arrives
  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      mem_q[r_slot_q][recv_q[r_slot_q][BEAT_W-1:0]]      <= r_data_q;
      beat_err_q[r_slot_q][recv_q[r_slot_q][BEAT_W-1:0]] <= r_err_q || err_seen_q[r_slot_q];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_rready_never_low, !axi_rvalid_i || axi_rready_o, clk_i, rst_ni)
  `LHS_ASSERT(a_r_slot_held, !r_valid_q || valid_q[r_slot_q], clk_i, rst_ni)
  `LHS_ASSERT(a_r_within_burst, !r_valid_q || (recv_q[r_slot_q] < info_q[r_slot_q].len), clk_i,
              rst_ni)
  `LHS_ASSERT(a_r_last,
              !r_valid_q || (r_last_q == (recv_q[r_slot_q] == (info_q[r_slot_q].len - LEN_W'(1)))),
              clk_i, rst_ni)
  `LHS_ASSERT(a_alloc_free_slot, !alloc_i || !valid_q[alloc_slot_i], clk_i, rst_ni)
  `LHS_ASSERT(a_alloc_len,
              !alloc_i || ((alloc_info_i.len != '0) && (alloc_info_i.len <= LEN_W'(SLOT_BEATS))),
              clk_i, rst_ni)
  `LHS_ASSERT(a_data_part, !data_valid_o || (data_part_o < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_desc_part, !desc_valid_o || (desc_part_o < PART_W'(NUM_PART)), clk_i, rst_ni)

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_assert
    `LHS_ASSERT(a_ptr_order,
                !valid_q[s] || ((rdptr_q[s] <= recv_q[s]) && (recv_q[s] <= info_q[s].len)), clk_i,
                rst_ni)
  end

endmodule

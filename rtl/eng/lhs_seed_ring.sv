// =============================================================================
// lhs_seed_ring.sv
// Seed memory ring with next-pattern prefetch
// =============================================================================

`include "lhs_assert.svh"

module lhs_seed_ring
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic clear_i,
  input logic two_words_i,

  // SEED words from the link
  input  logic        wr_valid_i,
  input  logic [63:0] wr_data_i,
  output logic        wr_ready_o,

  // Prefetched seeds of the next pattern
  input  logic              take_i,
  output logic              ready_o,
  output logic [PRPG_W-1:0] seed_o,
  output logic [PRPG_W-1:0] mask_seed_o,
  output logic              credit_o,
  output logic              busy_o,

  // Port of the memory BIST unit, which owns the memory while selected
  input  logic                   bist_sel_i,
  input  logic                   bist_req_i,
  input  logic                   bist_we_i,
  input  logic [SEED_ADDR_W-1:0] bist_addr_i,
  input  logic [           63:0] bist_wdata_i,
  output logic [           63:0] bist_rdata_o
);

  localparam int unsigned PTR_W = SEED_ADDR_W + 1;
  localparam int unsigned COUNT_W = SEED_ADDR_W + 1;

  // ===========================================================================
  // Ring pointers
  // ===========================================================================

  // The occupancy is kept in its own register, so ready and the prefetch
  // request need no pointer subtraction.
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               full;
  logic               write;
  logic               read;

  assign full = count_q[COUNT_W-1];

  // ===========================================================================
  // Prefetch control
  // ===========================================================================

  // fill_q counts words read for the next pattern, including one in flight.
  logic [        1:0] fill_q;
  logic [        1:0] need;
  logic               pending_q;
  logic               slot_q;
  logic [       63:0] rdata;
  logic [       63:0] seed_q;
  logic [       63:0] mask_next_q;
  logic [       63:0] mask_seed_q;
  logic               credit_q;

  // The read request is registered from the next fill and count for either
  // prefetch depth, and the depth of the session only selects. The request
  // gates the write ready, which the link's dispatch waits for.
  logic               short1_q;
  logic               short2_q;
  logic [COUNT_W-1:0] count_d;
  logic [        1:0] fill_d;

  assign need  = two_words_i ? 2'd2 : 2'd1;
  // A take only comes with a full prefetch register, so it never meets a read.
  // The ring stands still while the memory BIST unit owns the memory.
  assign read  = !clear_i && !bist_sel_i && (two_words_i ? short2_q : short1_q);
  assign write = wr_valid_i && wr_ready_o;

  always_comb begin
    count_d = count_q;
    fill_d  = fill_q;
    if (clear_i) begin
      count_d = '0;
      fill_d  = '0;
    end else begin
      if (write && !read) begin
        count_d = count_q + 1'b1;
      end else if (read && !write) begin
        count_d = count_q - 1'b1;
      end
      if (read) begin
        fill_d = fill_q + 1'b1;
      end else if (take_i) begin
        fill_d = '0;
      end
    end
  end

  // The read takes the port, so a write waits one cycle
  logic active_q;

  assign wr_ready_o = active_q && !full && !read && !clear_i && !bist_sel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      count_q   <= '0;
      fill_q    <= '0;
      short1_q  <= 1'b0;
      short2_q  <= 1'b0;
      pending_q <= 1'b0;
      slot_q    <= 1'b0;
      credit_q  <= 1'b0;
    end else begin
      active_q  <= 1'b1;
      credit_q  <= pending_q && !clear_i;
      pending_q <= read;
      count_q   <= count_d;
      fill_q    <= fill_d;
      short1_q  <= (fill_d < 2'd1) && (count_d != '0);
      short2_q  <= (fill_d < 2'd2) && (count_d != '0);

      if (clear_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (write) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (read) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
          slot_q   <= fill_q[0];
        end
      end
    end
  end

  // ===========================================================================
  // Seed memory
  // ===========================================================================

  logic                   ram_req;
  logic                   ram_we;
  logic [SEED_ADDR_W-1:0] ram_addr;
  logic [           63:0] ram_wdata;

  assign ram_req = bist_sel_i ? bist_req_i : (read || write);
  assign ram_we = bist_sel_i ? bist_we_i : !read;
  assign ram_addr  = bist_sel_i ? bist_addr_i
                   : (read ? rd_ptr_q[SEED_ADDR_W-1:0] : wr_ptr_q[SEED_ADDR_W-1:0]);
  assign ram_wdata = bist_sel_i ? bist_wdata_i : wr_data_i;

  lhs_ram_sp #(
    .DEPTH(SEED_DEPTH),
    .WIDTH(64)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(rdata)
  );

  assign bist_rdata_o = rdata;

  // ===========================================================================
  // Prefetch registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q      <= '0;
      mask_next_q <= '0;
      mask_seed_q <= '0;
    end else begin
      if (pending_q && !slot_q) begin
        seed_q <= rdata;
      end
      if (pending_q && slot_q) begin
        mask_next_q <= rdata;
      end
      if (take_i && two_words_i) begin
        mask_seed_q <= mask_next_q;
      end
    end
  end

  assign ready_o     = (fill_q == need) && !pending_q;
  assign seed_o      = seed_q;
  assign mask_seed_o = mask_seed_q;
  assign credit_o    = credit_q;
  assign busy_o      = read || pending_q || credit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_read_request,
              read == (!clear_i && !bist_sel_i && (fill_q < need) && (count_q != '0)), clk_i,
              rst_ni)
  `LHS_ASSERT(a_still_when_owned, bist_sel_i |-> !write && !read && !take_i, clk_i, rst_ni)
  `LHS_ASSERT(a_take_when_ready, take_i |-> ready_o && !read, clk_i, rst_ni)
  `LHS_ASSERT(a_no_overflow, wr_valid_i |-> !full, clk_i, rst_ni)
  `LHS_ASSERT(a_count_range, count_q <= COUNT_W'(SEED_DEPTH), clk_i, rst_ni)
  `LHS_ASSERT(a_count_matches, count_q == COUNT_W'(wr_ptr_q - rd_ptr_q), clk_i, rst_ni)
  `LHS_ASSERT(a_fill_range, fill_q <= 2'd2, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN(a_ready_known, {wr_ready_o, ready_o, credit_o}, clk_i, rst_ni)

endmodule

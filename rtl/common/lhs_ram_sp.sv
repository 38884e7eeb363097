// =============================================================================
// lhs_ram_sp.sv
// Single-port RAM mapped to macros or flops
// =============================================================================

`include "lhs_assert.svh"

module lhs_ram_sp #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // rdata_o is valid in the cycle after a read request (req_i high, we_i low)
  // and undefined after any other cycle, since a write leaves the read port
  // of a macro undefined.
  localparam int unsigned BITS = DEPTH * WIDTH;

  if (DEPTH == 512 && WIDTH == 64) begin : g_seed_macros

    // =========================================================================
    // 512 x 64: two fakeram_256x64, bank chosen by the top address bit
    // =========================================================================

    logic [1:0][WIDTH-1:0] bank_rdata;
    logic                  bank_q;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i && (addr_i[ADDR_W-1] == 1'(b))),
        .we_in  (we_i),
        .addr_in(addr_i[ADDR_W-2:0]),
        .wd_in  (wdata_i),
        .rd_out (bank_rdata[b])
      );
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        bank_q <= addr_i[ADDR_W-1];
      end
    end

    assign rdata_o = bank_rdata[bank_q];

  end else if (DEPTH == 64 && WIDTH == 256) begin : g_mask_macro

    // =========================================================================
    // 64 x 256: one fakeram7_64x256
    // =========================================================================

    fakeram7_64x256 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );

  end else if (BITS <= 4096) begin : g_flops

    // =========================================================================
    // Up to 4,096 bits: flops
    // =========================================================================

    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_unsupported

    $error("lhs_ram_sp: no mapping for this DEPTH and WIDTH");

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(controls_known, req_i === 1'b1 |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `LHS_ASSERT(address_in_range, req_i === 1'b1 |-> {1'b0, addr_i} < (ADDR_W + 1)'(DEPTH), clk_i,
              1'b1)

endmodule

// =============================================================================
// axi_mem_pkg.sv
// Memory contents and random source of the AXI4 memory model
// =============================================================================

`timescale 1ns / 1ps

package axi_mem_pkg;

  // ===========================================================================
  // Default contents
  // ===========================================================================

  // Every unwritten 64-bit word holds a mix of its byte address, so a
  // testbench knows what any read must return without storing it.
  function automatic logic [63:0] pattern(input logic [31:0] addr);
    logic [63:0] x;
    x = {32'h9E37_79B9 ^ {addr[31:3], 3'b000}, {addr[31:3], 3'b000} * 32'h85EB_CA6B};
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  // ===========================================================================
  // Random source
  // ===========================================================================

  // xorshift64*, so a seed gives the same run in every simulator
  class rand_src;
    logic [63:0] state;

    function new(input int unsigned seed);
      state = {32'h2545_F491, seed} ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == '0) begin
        state = 64'd1;
      end
    endfunction

    function logic [31:0] next();
      logic [63:0] product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    // Uniform in lo .. hi
    function int unsigned range(input int unsigned lo, input int unsigned hi);
      if (hi <= lo) begin
        return lo;
      end
      return lo + (next() % (hi - lo + 1));
    endfunction

    // True with the given percentage
    function bit chance(input int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

endpackage

// =============================================================================
// fakeram_256x64.sv
// Simulation model of the 256 x 64 SRAM macro
// =============================================================================

// Pin names follow the platform's macro. Synthesis reads only the ports.
module fakeram_256x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

`ifndef SYNTHESIS

  logic [63:0] mem[256];

  // A write leaves the read port undefined, and the port holds its last
  // value while the macro is not enabled.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if ($isunknown({we_in, addr_in})) begin
        $error("%m: unknown write enable or address while enabled");
        rd_out <= 'x;
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      $error("%m: unknown chip enable");
      rd_out <= 'x;
    end
  end

`endif

endmodule

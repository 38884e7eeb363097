// =============================================================================
// fv_tick_map.v
// Clock edges as free ticks for two-clock proofs
// =============================================================================

// Each clock becomes a free input that is high in a step where that clock has
// a rising edge. A register keeps its value in every other step, and one with
// an asynchronous reset shows its reset value in every step in which the reset
// is asserted. Edges of both clocks in one step sample the values before the
// step, as two edges at the same instant do.

(* techmap_celltype = "$dff" *)
module fv_tick_dff (
  CLK,
  D,
  Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire _TECHMAP_FAIL_ = !CLK_POLARITY;

  \$ff #(
    .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
    .D(CLK ? D : Q),
    .Q(Q)
  );
endmodule

(* techmap_celltype = "$adff" *)
module fv_tick_adff (
  CLK,
  ARST,
  D,
  Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ARST_POLARITY = 1'b1;
  parameter ARST_VALUE = 0;

  input CLK;
  input ARST;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire _TECHMAP_FAIL_ = !CLK_POLARITY;
  wire [WIDTH-1:0] state;
  wire reset = ARST == ARST_POLARITY;

  \$ff #(
    .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
    .D(reset ? ARST_VALUE : (CLK ? D : Q)),
    .Q(state)
  );

  assign Q = reset ? ARST_VALUE : state;
endmodule

(* techmap_celltype = "$aldff" *)
module fv_tick_aldff (
  CLK,
  ALOAD,
  AD,
  D,
  Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire _TECHMAP_FAIL_ = !CLK_POLARITY;
  wire [WIDTH-1:0] state;
  wire load = ALOAD == ALOAD_POLARITY;

  \$ff #(
    .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
    .D(load ? AD : (CLK ? D : Q)),
    .Q(state)
  );

  assign Q = load ? AD : state;
endmodule

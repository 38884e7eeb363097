// =============================================================================
// lhs_assert.svh
// Assertion, assumption and cover macros
// =============================================================================

`ifndef LHS_ASSERT_SVH
`define LHS_ASSERT_SVH

// =============================================================================
// Concurrent forms
// =============================================================================

// Every property is sampled at the rising clock edge and disabled while the
// active-low reset is asserted. All forms vanish when SYNTHESIS is defined.
//
// Nothing is sampled at time zero. A simulator may clock the design there
// before a reset held low from time zero has cleared the stages of a reset
// synchronizer, so a synchronized reset and the state behind it still hold
// their power-up values at that edge.

`ifndef SYNTHESIS

`define LHS_CHECK_OFF(rst_n) (!(rst_n) || ($realtime == 0))

`define LHS_ASSERT(name, prop, clk, rst_n)                                    \
  name: assert property (@(posedge (clk)) disable iff (`LHS_CHECK_OFF(rst_n)) \
    (prop)) else $error("assertion %m failed");

`define LHS_ASSUME(name, prop, clk, rst_n)                                    \
  name: assume property (@(posedge (clk)) disable iff (`LHS_CHECK_OFF(rst_n)) \
    (prop)) else $error("assumption %m failed");

`define LHS_COVER(name, prop, clk, rst_n)                                     \
  name: cover property (@(posedge (clk)) disable iff (`LHS_CHECK_OFF(rst_n))  \
    (prop));

`define LHS_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `LHS_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define LHS_ASSERT_KNOWN_IF(name, sig, valid, clk, rst_n) \
  `LHS_ASSERT(name, (valid) |-> !$isunknown(sig), clk, rst_n)

`define LHS_ASSERT_STABLE(name, valid, ready, data, clk, rst_n) \
  `LHS_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(data), clk, rst_n)

`else

`define LHS_ASSERT(name, prop, clk, rst_n)
`define LHS_ASSUME(name, prop, clk, rst_n)
`define LHS_COVER(name, prop, clk, rst_n)
`define LHS_ASSERT_KNOWN(name, sig, clk, rst_n)
`define LHS_ASSERT_KNOWN_IF(name, sig, valid, clk, rst_n)
`define LHS_ASSERT_STABLE(name, valid, ready, data, clk, rst_n)

`endif

// =============================================================================
// Single-expression forms for formal proofs
// =============================================================================

// The formal reader takes only immediate assertions, so under FORMAL these
// expand to an assert inside a clocked block. The expression must be a plain
// Boolean of the current cycle (no implication or sequence). The simulator
// runs the same check as a concurrent property.

`ifdef FORMAL

`define LHS_ASSERT_I(name, expr, clk, rst_n)                                  \
  always @(posedge (clk)) begin                                               \
    if (rst_n) begin                                                          \
      name: assert (expr);                                                    \
    end                                                                       \
  end

`define LHS_ASSUME_I(name, expr, clk, rst_n)                                  \
  always @(posedge (clk)) begin                                               \
    if (rst_n) begin                                                          \
      name: assume (expr);                                                    \
    end                                                                       \
  end

`define LHS_COVER_I(name, expr, clk, rst_n)                                   \
  always @(posedge (clk)) begin                                               \
    if (rst_n) begin                                                          \
      name: cover (expr);                                                     \
    end                                                                       \
  end

`elsif SYNTHESIS

`define LHS_ASSERT_I(name, expr, clk, rst_n)
`define LHS_ASSUME_I(name, expr, clk, rst_n)
`define LHS_COVER_I(name, expr, clk, rst_n)

`else

`define LHS_ASSERT_I(name, expr, clk, rst_n) `LHS_ASSERT(name, expr, clk, rst_n)
`define LHS_ASSUME_I(name, expr, clk, rst_n) `LHS_ASSUME(name, expr, clk, rst_n)
`define LHS_COVER_I(name, expr, clk, rst_n) `LHS_COVER(name, expr, clk, rst_n)

`endif

`endif

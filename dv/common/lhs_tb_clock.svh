// =============================================================================
// lhs_tb_clock.svh
// Testbench clock and seed helpers
// =============================================================================

`ifndef LHS_TB_CLOCK_SVH
`define LHS_TB_CLOCK_SVH

// Seeds the process that calls it from +seed=N, so every simulator draws a
// fixed sequence for a given seed.
`define LHS_TB_SEED(seed_var)                                                 \
  if (!$value$plusargs("seed=%d", seed_var)) begin                            \
    seed_var = 1;                                                             \
  end                                                                         \
  process::self().srandom(seed_var);

// Free-running clock whose half period can be changed while it runs
`define LHS_TB_CLOCK(clk, half_period)                                        \
  initial begin                                                               \
    clk = 1'b0;                                                               \
    forever begin                                                             \
      #(half_period) clk = ~clk;                                              \
    end                                                                       \
  end

`endif

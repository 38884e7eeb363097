// =============================================================================
// tb_lhs_ram_sp.sv
// RAM wrapper mappings against an array model
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_ram_sp;

  logic    clk;
  realtime half = 0.833;

  `LHS_TB_CLOCK(clk, half)

  int seed;
  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  // ===========================================================================
  // One wrapper instance with its own random traffic and model
  // ===========================================================================

  // Each mapping runs the same sequence: every word written once, then random
  // reads and writes with back-to-back accesses, then every word read back.
  // The whole sequence is drawn first and played from one clocked block.
  `define LHS_RAM_CASE(label, depth, width, count_var)                        \
    localparam int unsigned label``_AW = $clog2(depth);                       \
    typedef struct packed {                                                   \
      logic                   req;                                            \
      logic                   we;                                             \
      logic [label``_AW-1:0]  addr;                                           \
    } label``_op_t;                                                           \
                                                                              \
    logic                   label``_req   = 1'b0;                             \
    logic                   label``_we    = 1'b0;                             \
    logic [label``_AW-1:0]  label``_addr  = '0;                               \
    logic [width-1:0]       label``_wdata = '0;                               \
    logic [width-1:0]       label``_rdata;                                    \
    logic [width-1:0]       label``_model [depth];                            \
    logic                   label``_check = 1'b0;                             \
    logic [width-1:0]       label``_expect;                                   \
    label``_op_t            label``_ops [$];                                  \
    int                     count_var = 0;                                    \
                                                                              \
    lhs_ram_sp #(                                                             \
      .DEPTH (depth),                                                         \
      .WIDTH (width)                                                          \
    ) u_``label (                                                             \
      .clk_i   (clk),                                                         \
      .req_i   (label``_req),                                                 \
      .we_i    (label``_we),                                                  \
      .addr_i  (label``_addr),                                                \
      .wdata_i (label``_wdata),                                               \
      .rdata_o (label``_rdata)                                                \
    );                                                                        \
                                                                              \
    always @(posedge clk) begin                                               \
      if (label``_check) begin                                                \
        if (label``_rdata !== label``_expect) begin                           \
          fail($sformatf(`"label: read %h, expected %h`",                     \
                         label``_rdata, label``_expect));                     \
        end                                                                   \
        count_var++;                                                          \
      end                                                                     \
      label``_check <= 1'b0;                                                  \
      if (label``_req && !label``_we) begin                                   \
        label``_check  <= 1'b1;                                               \
        label``_expect <= label``_model[label``_addr];                        \
      end                                                                     \
      if (label``_req && label``_we) begin                                    \
        label``_model[label``_addr] = label``_wdata;                          \
      end                                                                     \
      if (started && label``_ops.size() > 0) begin                            \
        label``_op_t op;                                                      \
        op = label``_ops.pop_front();                                         \
        label``_req  <= op.req;                                               \
        label``_we   <= op.req ? op.we : 1'bx;                                \
        label``_addr <= op.req ? op.addr : 'x;                                \
        for (int w = 0; w < width; w += 32) begin                             \
          label``_wdata[w +: 32] <= $urandom();                               \
        end                                                                   \
      end else begin                                                          \
        label``_req <= 1'b0;                                                  \
      end                                                                     \
    end                                                                       \
                                                                              \
    initial begin                                                             \
      int last_addr;                                                          \
      last_addr = 0;                                                          \
      wait (started);                                                         \
      for (int a = 0; a < depth; a++) begin                                   \
        label``_ops.push_back('{req: 1'b1, we: 1'b1, addr: label``_AW'(a)});  \
      end                                                                     \
      for (int i = 0; i < 4000; i++) begin                                    \
        int addr;                                                             \
        addr = $urandom_range(depth - 1);                                     \
        if ($urandom_range(99) < 25) begin                                    \
          addr = last_addr;                                                   \
        end                                                                   \
        last_addr = addr;                                                     \
        label``_ops.push_back('{req: 1'b1, we: ($urandom_range(99) < 33),     \
                                addr: label``_AW'(addr)});                    \
        if ($urandom_range(99) < 25) begin                                    \
          repeat ($urandom_range(1, 3)) begin                                 \
            label``_ops.push_back('{req: 1'b0, we: 1'b0, addr: '0});          \
          end                                                                 \
        end                                                                   \
      end                                                                     \
      for (int a = 0; a < depth; a++) begin                                   \
        label``_ops.push_back('{req: 1'b1, we: 1'b0, addr: label``_AW'(a)});  \
      end                                                                     \
    end

  bit started = 1'b0;


  `LHS_RAM_CASE(seed, 512, 64,  seed_reads)
  `LHS_RAM_CASE(mask, 64,  256, mask_reads)
  `LHS_RAM_CASE(flop, 32,  64,  flop_reads)
  `LHS_RAM_CASE(tiny, 16,  12,  tiny_reads)

  // ===========================================================================
  // Mapping checks
  // ===========================================================================

  // The words must sit in the macros that the mapping names: the upper half
  // of the 512-word memory in the second fakeram_256x64.
  task automatic check_mapping();
    for (int a = 0; a < 256; a++) begin
      if (u_seed.g_seed_macros.g_bank[0].u_macro.mem[a] !== seed_model[a] ||
          u_seed.g_seed_macros.g_bank[1].u_macro.mem[a] !== seed_model[a + 256]) begin
        fail($sformatf("seed word %0d is not in the expected macro", a));
      end
    end
    for (int a = 0; a < 64; a++) begin
      if (u_mask.g_mask_macro.u_macro.mem[a] !== mask_model[a]) begin
        fail($sformatf("mask word %0d is not in the macro", a));
      end
    end
  endtask

  initial begin
    `LHS_TB_SEED(seed)
    #(3.1);
    started = 1'b1;
    #(1.0);
    wait (seed_ops.size() == 0 && mask_ops.size() == 0 && flop_ops.size() == 0 &&
          tiny_ops.size() == 0);
    repeat (3) @(posedge clk);
    check_mapping();
    $display("reads checked: seed %0d, mask %0d, flops %0d, small flops %0d",
             seed_reads, mask_reads, flop_reads, tiny_reads);
    if (seed_reads < 1500 || mask_reads < 1000 || flop_reads < 1000 || tiny_reads < 1000) begin
      fail("too few reads to judge the test");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(1_000_000.0);
    $fatal(1, "watchdog: test did not end");
  end

endmodule

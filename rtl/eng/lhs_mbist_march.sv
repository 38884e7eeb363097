// =============================================================================
// lhs_mbist_march.sv
// March steps, addresses, data, pacing and rate points
// =============================================================================

`include "lhs_assert.svh"

module lhs_mbist_march
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Algorithm, stable during a pass
  input march_elem_t [      MARCH_MAX-1:0] elem_i,
  input logic        [  MARCH_COUNT_W-1:0] elements_i,
  input logic        [NUM_BACKGROUNDS-1:0] backgrounds_i,
  input addr_order_e                       order_i,

  // Geometry of the memory under test, stable during a pass
  input logic [    MEM_ADDR_W-1:0] addr_mask_i,
  input logic [MEM_COL_LOG2_W-1:0] col_mux_log2_i,
  input logic [    MEM_DATA_W-1:0] width_mask_i,

  // Control
  input  logic                 start_i,
  input  logic                 halt_i,
  input  logic                 run_i,
  input  logic                 en_i,
  input  logic [MEM_IDX_W-1:0] id_i,
  output logic                 quiet_o,

  // Rate
  input  rate_t rate_i,
  input  logic  rate_wait_i,
  output rate_t rate_o,
  output logic  apply_o,
  input  logic  cmp_busy_i,

  // Memory port registers
  output logic                  mem_en_o,
  output logic [ MEM_IDX_W-1:0] mem_id_o,
  output logic [MEM_ADDR_W-1:0] mem_addr_o,
  output logic                  mem_we_o,
  output logic                  mem_re_o,
  output logic [MEM_DATA_W-1:0] mem_wdata_o,

  // Expected data and origin of the read in the port registers
  output logic                             rd_flip_o,
  output logic                             rd_alt_o,
  output logic        [   MARCH_IDX_W-1:0] rd_elem_o,
  output logic        [MARCH_OP_IDX_W-1:0] rd_op_o,
  output background_e                      rd_bg_o,

  // Current step
  output logic [ MEM_ADDR_W-1:0] step_addr_o,
  output logic [MARCH_IDX_W-1:0] step_elem_o
);

  // ===========================================================================
  // Idle cycles after a step
  // ===========================================================================

  // A step of n operations at divider d owes ceil(n x d / 4) - n idle cycles
  localparam int unsigned IDLE_W = 5;
  localparam int unsigned DIV_SEL = 4;
  localparam int unsigned NUM_DIVS = 1 << DIV_SEL;
  localparam int unsigned OPS_SEL = 3;
  localparam int unsigned NUM_OPS = 1 << OPS_SEL;

  typedef logic [NUM_DIVS-1:0][NUM_OPS-1:0][IDLE_W-1:0] idle_table_t;

  function automatic idle_table_t idle_table();
    idle_table_t table_v;
    table_v = '0;
    for (int unsigned d = DIV_MIN; d <= DIV_MAX; d++) begin
      for (int unsigned n = 1; n <= MARCH_OPS_MAX; n++) begin
        table_v[d-DIV_MIN][n] = IDLE_W'(((n * d + 3) >> 2) - n);
      end
    end
    return table_v;
  endfunction

  localparam idle_table_t IDLE = idle_table();

  localparam logic [MEM_DATA_W-1:0] ODD_BITS = {(MEM_DATA_W / 2) {2'b10}};

  // ===========================================================================
  // Rate in force and rate points
  // ===========================================================================

  localparam rate_t RATE_PAUSED = '{pause: 1'b1, div: DIV_W'(DIV_MAX)};

  rate_t                  rate_q;
  logic                   step_active_q;
  logic                   rate_point;
  logic                   pending;
  logic                   go;
  logic                   take;
  logic  [   DIV_SEL-1:0] div_index;
  logic  [MEM_ADDR_W-1:0] addr_q;
  logic                   re_q;

  // A pending rate change holds the next step. A step is never taken while a
  // change is pending, so a rate point that starts a step takes the same rate.
  assign pending = rate_wait_i || (rate_i != rate_q);
  assign go = run_i && !rate_q.pause && !pending;
  assign rate_point = !step_active_q && !re_q && !cmp_busy_i;
  assign apply_o = rate_point || !run_i;

  // Out-of-range dividers pace at the slowest rate
  assign div_index  = ((rate_q.div < DIV_W'(DIV_MIN)) || (rate_q.div > DIV_W'(DIV_MAX)))
                    ? DIV_SEL'(DIV_MAX - DIV_MIN) : DIV_SEL'(rate_q.div - DIV_W'(DIV_MIN));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q <= RATE_PAUSED;
    end else if (apply_o) begin
      rate_q <= rate_i;
    end
  end

  assign rate_o = rate_q;

  // ===========================================================================
  // Address sequence
  // ===========================================================================

  localparam int unsigned COLS_W = 4;

  // The stepping controls are registered, because the order and geometry
  // arrive from other registers and the address step needs the whole cycle
  logic [    COLS_W-1:0] cols;
  logic                  row_fast_q;
  logic [MEM_ADDR_W-1:0] col_mask_q;
  logic [MEM_ADDR_W-1:0] row_mask_q;
  logic [MEM_ADDR_W-1:0] hold_q;

  assign cols = COLS_W'(1) << col_mux_log2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_fast_q <= 1'b0;
      col_mask_q <= '0;
      row_mask_q <= '0;
      hold_q     <= '0;
    end else begin
      row_fast_q <= (order_i == ORDER_ROW_FAST);
      col_mask_q <= {{(MEM_ADDR_W - COLS_W) {1'b0}}, cols - 1'b1} & addr_mask_i;
      row_mask_q <= addr_mask_i & ~({{(MEM_ADDR_W - COLS_W) {1'b0}}, cols - 1'b1});
      hold_q     <= (order_i == ORDER_ROW_FAST) ? ({{(MEM_ADDR_W - COLS_W) {1'b0}}, cols - 1'b1}
                                                   & addr_mask_i) : '0;
    end
  end

  // Next position of an element. Row fast steps the row field with the
  // column bits held, and carries into the column when the row wraps. The
  // held bits are forced to ones (up) or zeros (down) around the step, so a
  // plain increment or decrement steps the row field above them.
  function automatic logic [MEM_ADDR_W-1:0] next_addr(input logic [MEM_ADDR_W-1:0] addr,
                                                      input logic down);
    logic [MEM_ADDR_W-1:0] result;
    if (!down) begin
      if (row_fast_q && ((addr & row_mask_q) == row_mask_q)) begin
        result = (addr & col_mask_q) + 1'b1;
      end else begin
        result = (((addr | hold_q) + 1'b1) & ~hold_q) | (addr & hold_q);
      end
    end else begin
      if (row_fast_q && ((addr & row_mask_q) == '0)) begin
        result = row_mask_q | ((addr & col_mask_q) - 1'b1);
      end else begin
        result = (((addr & ~hold_q) - 1'b1) & ~hold_q) | (addr & hold_q);
      end
    end
    return result & addr_mask_i;
  endfunction

  // ===========================================================================
  // Step generator
  // ===========================================================================

  // The generator holds the next step ready, together with the element and
  // background that follow it, so a step can start in every cycle.
  //
  // The element after the next one is selected in the cycle after the take
  // that ends an element (advance_q), so the take only steers a register
  // copy. This needs two takes between element ends, which every memory of
  // at least two words gives (a_advance_spaced).
  logic                              gen_valid_q;
  logic        [     MEM_ADDR_W-1:0] gen_addr_q;
  logic        [    MARCH_IDX_W-1:0] gen_elem_q;
  march_elem_t                       gen_march_q;
  logic                              gen_last_elem_q;
  background_e                       gen_bg_q;
  logic        [    MARCH_IDX_W-1:0] nxt_idx_q;
  march_elem_t                       nxt_march_q;
  logic                              advance_q;

  logic                              gen_valid_d;
  logic        [     MEM_ADDR_W-1:0] gen_addr_d;
  logic        [    MARCH_IDX_W-1:0] gen_elem_d;
  march_elem_t                       gen_march_d;
  logic                              gen_last_elem_d;
  background_e                       gen_bg_d;
  logic        [    MARCH_IDX_W-1:0] nxt_idx_d;
  march_elem_t                       nxt_march_d;

  logic                              gen_last;
  logic        [NUM_BACKGROUNDS-1:0] bg_above;
  logic                              bg_more;
  background_e                       bg_next;
  background_e                       bg_first;
  logic        [      MARCH_IDX_W:0] after_nxt;
  logic        [    MARCH_IDX_W-1:0] wrap_nxt;

  // Selected backgrounds above the current one, and the lowest selected
  always_comb begin
    bg_above = backgrounds_i & ~((NUM_BACKGROUNDS'(2) << gen_bg_q) - 1'b1);
    bg_more  = |bg_above;
    bg_next  = BG_SOLID;
    for (int b = NUM_BACKGROUNDS - 1; b >= 0; b--) begin
      if (bg_above[b]) begin
        bg_next = background_e'(b);
      end
    end
    bg_first = BG_SOLID;
    for (int b = NUM_BACKGROUNDS - 1; b >= 0; b--) begin
      if (backgrounds_i[b]) begin
        bg_first = background_e'(b);
      end
    end
  end

  // Up and down elements of either order end at the top and bottom address
  assign gen_last  = (gen_addr_q == (gen_march_q.down ? '0 : addr_mask_i));
  assign after_nxt = {1'b0, nxt_idx_q} + 1'b1;
  assign wrap_nxt  = (after_nxt >= elements_i) ? '0 : after_nxt[MARCH_IDX_W-1:0];

  always_comb begin
    gen_valid_d     = gen_valid_q;
    gen_addr_d      = gen_addr_q;
    gen_elem_d      = gen_elem_q;
    gen_march_d     = gen_march_q;
    gen_last_elem_d = gen_last_elem_q;
    gen_bg_d        = gen_bg_q;
    nxt_idx_d       = nxt_idx_q;
    nxt_march_d     = nxt_march_q;

    if (start_i) begin
      gen_valid_d     = (elements_i != '0) && (backgrounds_i != '0);
      gen_elem_d      = '0;
      gen_march_d     = elem_i[0];
      gen_addr_d      = elem_i[0].down ? addr_mask_i : '0;
      gen_last_elem_d = (elements_i <= MARCH_COUNT_W'(1));
      nxt_idx_d       = (elements_i <= MARCH_COUNT_W'(1)) ? '0 : MARCH_IDX_W'(1);
      nxt_march_d     = elem_i[nxt_idx_d];
      gen_bg_d        = bg_first;
    end else begin
      if (advance_q) begin
        nxt_idx_d   = wrap_nxt;
        nxt_march_d = elem_i[wrap_nxt];
      end

      if (take && !gen_last) begin
        // Next address of the element
        gen_addr_d = next_addr(gen_addr_q, gen_march_q.down);
      end else if (take) begin
        // First address of the next element, or of the next background
        gen_elem_d      = nxt_idx_q;
        gen_march_d     = nxt_march_q;
        gen_addr_d      = nxt_march_q.down ? addr_mask_i : '0;
        gen_last_elem_d = (wrap_nxt == '0);
        if (gen_last_elem_q) begin
          gen_bg_d = bg_next;
          if (!bg_more) begin
            gen_valid_d = 1'b0;
          end
        end
      end
    end

    if (halt_i) begin
      gen_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q     <= 1'b0;
      gen_addr_q      <= '0;
      gen_elem_q      <= '0;
      gen_march_q     <= '0;
      gen_last_elem_q <= 1'b0;
      gen_bg_q        <= BG_SOLID;
      nxt_idx_q       <= '0;
      nxt_march_q     <= '0;
      advance_q       <= 1'b0;
    end else begin
      gen_valid_q     <= gen_valid_d;
      gen_addr_q      <= gen_addr_d;
      gen_elem_q      <= gen_elem_d;
      gen_march_q     <= gen_march_d;
      gen_last_elem_q <= gen_last_elem_d;
      gen_bg_q        <= gen_bg_d;
      nxt_idx_q       <= nxt_idx_d;
      nxt_march_q     <= nxt_march_d;
      advance_q       <= take && gen_last;
    end
  end

  // ===========================================================================
  // Address step
  // ===========================================================================

  logic [MARCH_OP_IDX_W-1:0] gen_count;
  logic                      gen_bg_bit;
  logic                      gen_alt;
  logic                      row_parity;
  logic                      col_parity;
  logic                      one_column;

  // Operation count, out-of-range counts clamped to 1 to 6
  assign gen_count = (gen_march_q.count == '0) ? MARCH_OP_IDX_W'(1)
                   : (gen_march_q.count > MARCH_OP_IDX_W'(MARCH_OPS_MAX))
                   ? MARCH_OP_IDX_W'(MARCH_OPS_MAX) : gen_march_q.count;

  // Background of the step's address. With one word per row the physical
  // column is the bit index, so checker and column alternate along the word.
  assign one_column = (col_mux_log2_i == '0);
  assign row_parity = gen_addr_q[{2'b00, col_mux_log2_i}];
  assign col_parity = gen_addr_q[0];

  always_comb begin
    unique case (gen_bg_q)
      BG_CHECKER: begin
        gen_bg_bit = one_column ? row_parity : (row_parity ^ col_parity);
        gen_alt    = one_column;
      end
      BG_ROW: begin
        gen_bg_bit = row_parity;
        gen_alt    = 1'b0;
      end
      BG_COLUMN: begin
        gen_bg_bit = one_column ? 1'b0 : col_parity;
        gen_alt    = one_column;
      end
      default: begin
        gen_bg_bit = 1'b0;
        gen_alt    = 1'b0;
      end
    endcase
  end

  march_op_t   [ MARCH_OPS_MAX-1:0] step_ops_q;
  logic        [MARCH_OP_IDX_W-1:0] step_op_q;
  logic        [MARCH_OP_IDX_W-1:0] step_left_q;
  logic        [        IDLE_W-1:0] step_idle_q;
  logic        [        IDLE_W-1:0] idle_q;
  logic        [    MEM_ADDR_W-1:0] step_addr_q;
  logic        [   MARCH_IDX_W-1:0] step_elem_q;
  background_e                      step_bg_q;
  logic                             step_bit_q;
  logic                             step_alt_q;

  logic                             step_active_d;
  march_op_t   [ MARCH_OPS_MAX-1:0] step_ops_d;
  logic        [MARCH_OP_IDX_W-1:0] step_op_d;
  logic        [MARCH_OP_IDX_W-1:0] step_left_d;
  logic        [        IDLE_W-1:0] step_idle_d;
  logic        [        IDLE_W-1:0] idle_d;
  logic        [    MEM_ADDR_W-1:0] step_addr_d;
  logic        [   MARCH_IDX_W-1:0] step_elem_d;
  background_e                      step_bg_d;
  logic                             step_bit_d;
  logic                             step_alt_d;

  logic                             ending;
  logic                             free;
  march_op_t                        op;

  assign op     = step_ops_q[0];
  assign ending = step_active_q && (step_left_q == '0);

  // The next step starts in the cycle after the last operation when no idle
  // cycle is owed, else once the owed cycles have passed
  assign free   = step_active_q ? (ending && (step_idle_q == '0)) : (idle_q <= IDLE_W'(1));
  assign take   = free && go && gen_valid_q;

  always_comb begin
    step_active_d = step_active_q;
    step_ops_d    = step_ops_q;
    step_op_d     = step_op_q;
    step_left_d   = step_left_q;
    step_idle_d   = step_idle_q;
    step_addr_d   = step_addr_q;
    step_elem_d   = step_elem_q;
    step_bg_d     = step_bg_q;
    step_bit_d    = step_bit_q;
    step_alt_d    = step_alt_q;
    idle_d        = (idle_q != '0) ? idle_q - 1'b1 : '0;

    // Issue one operation
    if (step_active_q) begin
      step_ops_d  = step_ops_q >> $bits(march_op_t);
      step_op_d   = step_op_q + 1'b1;
      step_left_d = step_left_q - 1'b1;
      if (ending) begin
        step_active_d = 1'b0;
        idle_d        = step_idle_q;
      end
    end

    // Take the generator's step
    if (take) begin
      step_active_d = 1'b1;
      step_ops_d    = gen_march_q.op;
      step_op_d     = '0;
      step_left_d   = gen_count - 1'b1;
      step_idle_d   = IDLE[div_index][gen_count];
      step_addr_d   = gen_addr_q;
      step_elem_d   = gen_elem_q;
      step_bg_d     = gen_bg_q;
      step_bit_d    = gen_bg_bit;
      step_alt_d    = gen_alt;
      idle_d        = '0;
    end

    // A pause drops the idle cycles still owed
    if (apply_o && rate_i.pause) begin
      idle_d = '0;
    end

    if (halt_i) begin
      step_active_d = 1'b0;
      idle_d        = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_active_q <= 1'b0;
      step_ops_q    <= '0;
      step_op_q     <= '0;
      step_left_q   <= '0;
      step_idle_q   <= '0;
      idle_q        <= '0;
      step_addr_q   <= '0;
      step_elem_q   <= '0;
      step_bg_q     <= BG_SOLID;
      step_bit_q    <= 1'b0;
      step_alt_q    <= 1'b0;
    end else begin
      step_active_q <= step_active_d;
      step_ops_q    <= step_ops_d;
      step_op_q     <= step_op_d;
      step_left_q   <= step_left_d;
      step_idle_q   <= step_idle_d;
      idle_q        <= idle_d;
      step_addr_q   <= step_addr_d;
      step_elem_q   <= step_elem_d;
      step_bg_q     <= step_bg_d;
      step_bit_q    <= step_bit_d;
      step_alt_q    <= step_alt_d;
    end
  end

  // ===========================================================================
  // Memory port registers
  // ===========================================================================

  logic                             issue;
  logic                             flip;
  logic        [    MEM_DATA_W-1:0] pattern;
  logic                             en_q;
  logic        [     MEM_IDX_W-1:0] id_q;
  logic                             we_q;
  logic        [    MEM_DATA_W-1:0] wdata_q;
  logic                             flip_q;
  logic                             alt_q;
  logic        [   MARCH_IDX_W-1:0] elem_q;
  logic        [MARCH_OP_IDX_W-1:0] op_idx_q;
  background_e                      bg_q;

  assign issue   = step_active_q && en_i && !halt_i;
  assign flip    = step_bit_q ^ op.invert;
  assign pattern = {MEM_DATA_W{flip}} ^ ({MEM_DATA_W{step_alt_q}} & ODD_BITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q     <= 1'b0;
      id_q     <= '0;
      addr_q   <= '0;
      we_q     <= 1'b0;
      re_q     <= 1'b0;
      wdata_q  <= '0;
      flip_q   <= 1'b0;
      alt_q    <= 1'b0;
      elem_q   <= '0;
      op_idx_q <= '0;
      bg_q     <= BG_SOLID;
    end else begin
      en_q     <= en_i;
      id_q     <= en_i ? id_i : '0;
      addr_q   <= issue ? step_addr_q : '0;
      we_q     <= issue && op.write;
      re_q     <= issue && !op.write;
      wdata_q  <= (issue && op.write) ? (pattern & width_mask_i) : '0;
      flip_q   <= flip;
      alt_q    <= step_alt_q;
      elem_q   <= step_elem_q;
      op_idx_q <= step_op_q;
      bg_q     <= step_bg_q;
    end
  end

  assign mem_en_o    = en_q;
  assign mem_id_o    = id_q;
  assign mem_addr_o  = addr_q;
  assign mem_we_o    = we_q;
  assign mem_re_o    = re_q;
  assign mem_wdata_o = wdata_q;

  assign rd_flip_o   = flip_q;
  assign rd_alt_o    = alt_q;
  assign rd_elem_o   = elem_q;
  assign rd_op_o     = op_idx_q;
  assign rd_bg_o     = bg_q;

  assign quiet_o     = !gen_valid_q && !step_active_q && !re_q && !start_i;
  assign step_addr_o = step_addr_q;
  assign step_elem_o = step_elem_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_we_re_exclusive, !(we_q && re_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_port_zero_without_en,
                en_q || !(we_q || re_q || (|addr_q) || (|wdata_q) || (|id_q)), clk_i, rst_ni)
  `LHS_ASSERT_I(a_wdata_only_with_write, we_q || (wdata_q == '0), clk_i, rst_ni)
  `LHS_ASSERT_I(a_addr_in_range, (addr_q & ~addr_mask_i) == '0 || !(we_q || re_q), clk_i, rst_ni)
  `LHS_ASSERT(a_step_consecutive, step_active_q && !ending && !halt_i |=> step_active_q, clk_i,
              rst_ni)
  `LHS_ASSERT(a_step_ops_at_port, step_active_q && en_i && !halt_i |=> we_q || re_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_no_take_paused, !take || !rate_q.pause, clk_i, rst_ni)
  `LHS_ASSERT_I(a_take_keeps_rate, !take || !apply_o || (rate_i == rate_q), clk_i, rst_ni)
  `LHS_ASSERT(a_rate_held, !apply_o |=> $stable(rate_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_advance_spaced, !(advance_q && take && gen_last), clk_i, rst_ni)
  `LHS_ASSERT_I(a_no_gen_at_start, !start_i || !gen_valid_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_idle_bounded, idle_q <= IDLE[DIV_MAX-DIV_MIN][MARCH_OPS_MAX], clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_pwr_pricer.sv
// Shared pricing unit and per-session price registers
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_pricer
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART
) (
  input logic clk_i,
  input logic rst_ni,

  // Tables to price with
  input logic [  NUM_PART-1:0][   BASE_W-1:0]               base_i,
  input logic [  NUM_PART-1:0][   BASE_W-1:0]               mbase_i,
  input logic [NUM_LAUNCH-1:0][NUM_MODES-1:0][FACTOR_W-1:0] factor_i,

  // Session keys
  input logic         [NUM_SESS-1:0]            live_i,
  input sess_kind_e   [NUM_SESS-1:0]            kind_i,
  input toggle_mode_e [NUM_SESS-1:0]            mode_i,
  input launch_e      [NUM_SESS-1:0]            launch_i,
  input logic         [NUM_SESS-1:0]            loaded_i,
  input logic         [NUM_SESS-1:0][DIV_W-1:0] div_i,

  // Copy of another pricer's results, taken with the tables it used
  input logic                                                             load_i,
  input logic               [  NUM_PART-1:0][   BASE_W-1:0]               load_base_i,
  input logic               [  NUM_PART-1:0][   BASE_W-1:0]               load_mbase_i,
  input logic               [NUM_LAUNCH-1:0][NUM_MODES-1:0][FACTOR_W-1:0] load_factor_i,
  input lhs_pwr_prices_t    [  NUM_SESS-1:0]                              load_prices_i,
  input lhs_pwr_price_key_t [  NUM_SESS-1:0]                              load_keys_i,
  input logic               [  NUM_SESS-1:0]                              load_ok_i,

  output lhs_pwr_prices_t    [NUM_SESS-1:0] prices_o,
  output lhs_pwr_price_key_t [NUM_SESS-1:0] keys_o,
  output logic               [NUM_SESS-1:0] ok_o,
  output logic               [NUM_SESS-1:0] slow_valid_o,
  output logic               [NUM_SESS-1:0] rate_valid_o,
  output logic               [NUM_SESS-1:0] write_o
);

  localparam int unsigned SESS_W = (NUM_SESS > 1) ? $clog2(NUM_SESS) : 1;

  localparam logic [DIV_W-1:0] DIV_SLOW = DIV_W'(DIV_MAX);
  localparam logic [DIV_W-1:0] DIV_FAST = DIV_W'(DIV_MIN);

  // Until the first load is complete a logic session is priced at no less
  // than LOC plain, the factor of the flush. A memory session has its own
  // base and a fixed factor. The row is that of the session's launch kind.
  function automatic logic [FACTOR_W-1:0] factor_of(
      input logic [NUM_MODES-1:0][FACTOR_W-1:0] row, input logic [FACTOR_W-1:0] flush,
      input sess_kind_e kind, input toggle_mode_e mode, input logic loaded);
    if (kind == KIND_MEMORY) begin
      return MEM_FACTOR;
    end
    return (loaded || row[mode] >= flush) ? row[mode] : flush;
  endfunction

  // ===========================================================================
  // Validity
  // ===========================================================================

  lhs_pwr_price_key_t [  NUM_SESS-1:0]                              key;
  lhs_pwr_price_key_t [  NUM_SESS-1:0]                              done_key_q;
  lhs_pwr_prices_t    [  NUM_SESS-1:0]                              prices_q;
  logic               [  NUM_SESS-1:0]                              table_ok_q;
  logic               [  NUM_PART-1:0][   BASE_W-1:0]               base_last_q;
  logic               [  NUM_PART-1:0][   BASE_W-1:0]               mbase_last_q;
  logic               [NUM_LAUNCH-1:0][NUM_MODES-1:0][FACTOR_W-1:0] factor_last_q;
  logic                                                             table_change;
  logic               [  NUM_SESS-1:0]                              slow_valid;
  logic               [  NUM_SESS-1:0]                              rate_valid;

  assign table_change = (base_i != base_last_q) || (mbase_i != mbase_last_q) ||
                        (factor_i != factor_last_q);

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      key[s].kind = kind_i[s];
      key[s].mode = mode_i[s];
      key[s].launch = launch_i[s];
      key[s].loaded = loaded_i[s];
      key[s].div = div_i[s];
      slow_valid[s] = live_i[s] && table_ok_q[s] && !table_change &&
                      (done_key_q[s].kind == key[s].kind) &&
                      (done_key_q[s].mode == key[s].mode) &&
                      (done_key_q[s].launch == key[s].launch) &&
                      (done_key_q[s].loaded == key[s].loaded);
      rate_valid[s] = slow_valid[s] && (done_key_q[s].div == key[s].div);
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  // A session whose factor changed goes first, because the cut solver assumes
  // no saving for it until its divider-16 price is in. Each class is served
  // round-robin. The choice is made from the validity of the last cycle,
  // which keeps the table compare off the issue path, so a written session
  // stays in flight for one more cycle.
  logic [NUM_SESS-1:0] slow_valid_q;
  logic [NUM_SESS-1:0] rate_valid_q;
  logic [NUM_SESS-1:0] in_flight;
  logic [NUM_SESS-1:0] want_slow;
  logic [NUM_SESS-1:0] want_rate;
  logic [NUM_SESS-1:0] after_q;
  logic [NUM_SESS-1:0] pick;
  logic                pick_any;

  function automatic logic [NUM_SESS-1:0] first_of(input logic [NUM_SESS-1:0] request);
    logic [NUM_SESS-1:0] one;
    logic                found;
    one   = '0;
    found = 1'b0;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (request[s] && !found) begin
        one[s] = 1'b1;
        found  = 1'b1;
      end
    end
    return one;
  endfunction

  function automatic logic [NUM_SESS-1:0] rotate_pick(input logic [NUM_SESS-1:0] request,
                                                      input logic [NUM_SESS-1:0] after);
    return ((request & after) != '0) ? first_of(request & after) : first_of(request);
  endfunction

  always_comb begin
    want_slow = live_i & ~slow_valid_q & ~in_flight;
    want_rate = live_i & ~rate_valid_q & ~in_flight;
    pick = (want_slow != '0) ? rotate_pick(want_slow, after_q) : rotate_pick(want_rate, after_q);
    pick_any = (pick != '0);
  end

  // Stage 0: the picked session's inputs
  logic                                             issue_q;
  logic                                             issue_stale_q;
  logic               [   SESS_W-1:0]               issue_sess_q;
  lhs_pwr_price_key_t                               issue_key_q;
  logic               [   BASE_W-1:0]               issue_base_q;
  logic               [NUM_MODES-1:0][FACTOR_W-1:0] issue_row_q;
  logic               [ FACTOR_W-1:0]               issue_factor;
  logic               [    DIV_W-1:0]               issue_div;
  logic               [   SESS_W-1:0]               pick_index;
  lhs_pwr_price_key_t                               pick_key;
  logic               [   BASE_W-1:0]               pick_base;
  logic               [NUM_MODES-1:0][FACTOR_W-1:0] pick_row;

  // The factor row is chosen here, with the session's registered launch kind
  // and beside the base, so the issue stage keeps its single mode select.
  always_comb begin
    pick_index = '0;
    pick_key   = '0;
    pick_base  = '0;
    pick_row   = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (pick[s]) begin
        pick_index = SESS_W'(s);
        pick_key   = key[s];
        pick_base  = (kind_i[s] == KIND_MEMORY) ? mbase_i[s] : base_i[s];
        pick_row   = factor_i[launch_i[s]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_valid_q  <= '0;
      rate_valid_q  <= '0;
      after_q       <= '0;
      issue_q       <= 1'b0;
      issue_stale_q <= 1'b0;
      issue_sess_q  <= '0;
      issue_key_q   <= '0;
      issue_base_q  <= '0;
      issue_row_q   <= '0;
    end else begin
      slow_valid_q <= slow_valid;
      rate_valid_q <= rate_valid;
      if (pick_any) begin
        after_q <= ~((pick << 1) - NUM_SESS'(1));
      end
      issue_q       <= pick_any;
      issue_stale_q <= load_i;
      issue_sess_q  <= pick_index;
      issue_key_q   <= pick_key;
      issue_base_q  <= pick_base;
      issue_row_q   <= pick_row;
    end
  end

  // A table change while the factor is looked up here marks the entry stale
  assign issue_factor = factor_of(
      issue_row_q,
      factor_i[LAUNCH_LOC][TOGGLE_PLAIN],
      issue_key_q.kind,
      issue_key_q.mode,
      issue_key_q.loaded
  );
  assign issue_div = issue_key_q.div;

  // ===========================================================================
  // Price pipelines
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    logic               stale;
    logic [SESS_W-1:0]  sess;
    lhs_pwr_price_key_t key;
  } tag_t;

  tag_t              tag1_q;
  tag_t              tag2_q;
  logic              written_q;
  logic [SESS_W-1:0] written_sess_q;
  logic [ DIV_W-1:0] div_next;
  logic [COST_W-1:0] cost_next;
  logic [COST_W-1:0] cost_now;
  logic [COST_W-1:0] cost_slow;
  logic [       0:0] unused_key_next;
  logic [       0:0] unused_key_now;
  logic [       0:0] unused_key_slow;

  assign div_next = (issue_div > DIV_FAST) ? issue_div - DIV_W'(1) : issue_div;

  lhs_pwr_price u_next (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .base_i  (issue_base_q),
    .factor_i(issue_factor),
    .div_i   (div_next),
    .key_i   (1'b0),
    .cost_o  (cost_next),
    .key_o   (unused_key_next)
  );

  lhs_pwr_price u_now (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .base_i  (issue_base_q),
    .factor_i(issue_factor),
    .div_i   (issue_div),
    .key_i   (1'b0),
    .cost_o  (cost_now),
    .key_o   (unused_key_now)
  );

  lhs_pwr_price u_slow (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .base_i  (issue_base_q),
    .factor_i(issue_factor),
    .div_i   (DIV_SLOW),
    .key_i   (1'b0),
    .cost_o  (cost_slow),
    .key_o   (unused_key_slow)
  );

  // A table change or a copy makes every price in the pipeline stale. A
  // session picked in the cycle of a copy has read the old tables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q         <= '0;
      tag2_q         <= '0;
      written_q      <= 1'b0;
      written_sess_q <= '0;
    end else begin
      tag1_q.valid   <= issue_q;
      tag1_q.stale   <= issue_stale_q || table_change || load_i;
      tag1_q.sess    <= issue_sess_q;
      tag1_q.key     <= issue_key_q;
      tag2_q         <= tag1_q;
      written_q      <= tag2_q.valid;
      written_sess_q <= tag2_q.sess;
      if (table_change || load_i) begin
        tag2_q.stale <= 1'b1;
      end
    end
  end

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      in_flight[s] = (issue_q && issue_sess_q == SESS_W'(s)) ||
                     (tag1_q.valid && tag1_q.sess == SESS_W'(s)) ||
                     (tag2_q.valid && tag2_q.sess == SESS_W'(s)) ||
                     (written_q && written_sess_q == SESS_W'(s));
    end
  end

  // ===========================================================================
  // Price registers
  // ===========================================================================

  logic [NUM_SESS-1:0] write;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      write[s] = tag2_q.valid && !tag2_q.stale && !table_change && !load_i &&
                 (tag2_q.sess == SESS_W'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prices_q      <= '0;
      done_key_q    <= '0;
      table_ok_q    <= '0;
      base_last_q   <= '0;
      mbase_last_q  <= '0;
      factor_last_q <= '0;
    end else begin
      if (load_i) begin
        base_last_q   <= load_base_i;
        mbase_last_q  <= load_mbase_i;
        factor_last_q <= load_factor_i;
        prices_q      <= load_prices_i;
        done_key_q    <= load_keys_i;
        table_ok_q    <= load_ok_i;
      end else begin
        base_last_q   <= base_i;
        mbase_last_q  <= mbase_i;
        factor_last_q <= factor_i;
        if (table_change) begin
          table_ok_q <= '0;
        end
        for (int s = 0; s < NUM_SESS; s++) begin
          if (write[s]) begin
            prices_q[s].next <= cost_next;
            prices_q[s].now  <= cost_now;
            prices_q[s].slow <= cost_slow;
            done_key_q[s]    <= tag2_q.key;
            table_ok_q[s]    <= 1'b1;
          end
        end
      end
    end
  end

  assign prices_o     = prices_q;
  assign keys_o       = done_key_q;
  assign ok_o         = table_ok_q & {NUM_SESS{!table_change}};
  assign slow_valid_o = slow_valid;
  assign rate_valid_o = rate_valid;
  assign write_o      = write | {NUM_SESS{load_i}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_pick_one_hot, (pick & (pick - 1'b1)) == '0, clk_i, rst_ni)
  `LHS_ASSERT_I(a_pick_not_in_flight, (pick & in_flight) == '0, clk_i, rst_ni)

endmodule

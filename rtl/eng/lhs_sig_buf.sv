// =============================================================================
// lhs_sig_buf.sv
// Signature buffer and compare against expected values
// =============================================================================

`include "lhs_assert.svh"

module lhs_sig_buf
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic clear_i,

  // Snapshots: reserved when the window closes, pushed once the MISR settles
  input logic              reserve_i,
  input logic              push_i,
  input logic              push_last_i,
  input logic [MISR_W-1:0] push_data_i,

  // EXPECTED words from the link
  input  logic              exp_valid_i,
  input  logic [MISR_W-1:0] exp_data_i,
  output logic              exp_credit_o,

  output logic                 full_o,
  output logic                 fail_o,
  output logic [PATTERN_W-1:0] fail_window_o,
  output logic [PATTERN_W-1:0] windows_o,
  output logic                 compared_all_o
);

  localparam int unsigned COUNT_W = SIG_ADDR_W + 1;

  // ===========================================================================
  // Buffer
  // ===========================================================================

  // Entries hold either snapshots waiting for their expected values or
  // expected values waiting for their snapshots, never both, because a pair
  // is compared as soon as both halves exist.
  logic [    MISR_W-1:0] entry_q        [SIG_DEPTH];
  logic [SIG_ADDR_W-1:0] head_q;
  logic [SIG_ADDR_W-1:0] tail_q;
  logic [   COUNT_W-1:0] count_q;
  logic                  holds_exp_q;
  logic                  snap_waiting_q;
  logic                  exp_waiting_q;
  logic [    MISR_W-1:0] head_data;

  // A stored word is written into its entry one cycle later from the write
  // stage, so the link decode and the pairing never reach the 2,048 entry
  // flops. A head read in that cycle takes the word from the write stage.
  logic                  write_q;
  logic [SIG_ADDR_W-1:0] write_index_q;
  logic [    MISR_W-1:0] write_data_q;
  logic                  bypass_q;

  assign head_data = bypass_q ? write_data_q : entry_q[head_q];

  // ===========================================================================
  // Pairing
  // ===========================================================================

  logic              snap_waiting;
  logic              exp_waiting;
  logic              compare;
  logic              pop;
  logic              store;
  logic [MISR_W-1:0] store_data;
  logic              store_exp;

  // The waiting flags are registered from the next count, so the store
  // data select starts from flops and not from a decode of the count.
  assign snap_waiting = snap_waiting_q;
  assign exp_waiting  = exp_waiting_q;

  // A stored word is an expected value exactly when one arrives and no
  // snapshot waits for it
  assign store_data   = (exp_valid_i && !snap_waiting) ? exp_data_i : push_data_i;

  always_comb begin
    compare   = 1'b0;
    pop       = 1'b0;
    store     = 1'b0;
    store_exp = holds_exp_q;

    if (push_i && exp_valid_i) begin
      compare = 1'b1;
      if (snap_waiting || exp_waiting) begin
        pop   = 1'b1;
        store = 1'b1;
      end
    end else if (push_i) begin
      if (exp_waiting) begin
        compare = 1'b1;
        pop     = 1'b1;
      end else begin
        store     = 1'b1;
        store_exp = 1'b0;
      end
    end else if (exp_valid_i) begin
      if (snap_waiting) begin
        compare = 1'b1;
        pop     = 1'b1;
      end else begin
        store     = 1'b1;
        store_exp = 1'b1;
      end
    end
  end

  logic [SIG_ADDR_W-1:0] head_next;

  assign head_next = pop ? head_q + 1'b1 : head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      holds_exp_q <= 1'b0;
      write_q     <= 1'b0;
      bypass_q    <= 1'b0;
    end else if (clear_i) begin
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      holds_exp_q <= 1'b0;
      write_q     <= 1'b0;
      bypass_q    <= 1'b0;
    end else begin
      write_q  <= store;
      bypass_q <= store && (tail_q == head_next);
      head_q   <= head_next;
      if (store) begin
        tail_q      <= tail_q + 1'b1;
        holds_exp_q <= store_exp;
      end
      if (store && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !store) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage is data only and needs no reset
  always_ff @(posedge clk_i) begin
    if (store) begin
      write_index_q <= tail_q;
      write_data_q  <= store_data;
    end
    if (write_q) begin
      entry_q[write_index_q] <= write_data_q;
    end
  end

  // ===========================================================================
  // Compare pipeline
  // ===========================================================================

  logic                 cmp_valid_q;
  logic [   MISR_W-1:0] cmp_snap_q;
  logic [   MISR_W-1:0] cmp_exp_q;
  logic [PATTERN_W-1:0] cmp_window_q;
  logic [PATTERN_W-1:0] compared_q;
  logic [PATTERN_W-1:0] windows_q;
  logic                 fail_q;
  logic [PATTERN_W-1:0] fail_window_q;
  logic                 credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q   <= 1'b0;
      compared_q    <= '0;
      windows_q     <= '0;
      fail_q        <= 1'b0;
      fail_window_q <= NO_FAIL_WINDOW;
      credit_q      <= 1'b0;
    end else if (clear_i) begin
      cmp_valid_q   <= 1'b0;
      compared_q    <= '0;
      windows_q     <= '0;
      fail_q        <= 1'b0;
      fail_window_q <= NO_FAIL_WINDOW;
      credit_q      <= 1'b0;
    end else begin
      cmp_valid_q <= compare;
      credit_q    <= compare;
      if (compare) begin
        compared_q <= compared_q + 1'b1;
      end
      if (push_i) begin
        windows_q <= windows_q + 1'b1;
      end
      if (cmp_valid_q && (cmp_snap_q != cmp_exp_q) && !fail_q) begin
        fail_q        <= 1'b1;
        fail_window_q <= cmp_window_q;
      end
    end
  end

  // The operands load in every cycle and are read only in the cycle after a
  // compare. The waiting side of the buffer supplies its head, which needs
  // no compare decode, so the link's message state stays off these enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_snap_q   <= '0;
      cmp_exp_q    <= '0;
      cmp_window_q <= '0;
    end else begin
      cmp_snap_q   <= snap_waiting ? head_data : push_data_i;
      cmp_exp_q    <= exp_waiting ? head_data : exp_data_i;
      cmp_window_q <= compared_q;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  // Reservations count as waiting snapshots, so the engine sees the buffer
  // full before the snapshot of a closing window is pushed.
  logic               reserved_q;
  logic               final_q;
  logic               full_q;
  logic               done_q;
  logic [COUNT_W-1:0] snaps_next;
  logic [COUNT_W-1:0] count_next;
  logic               holds_exp_next;

  always_comb begin
    count_next = count_q;
    if (store && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !store) begin
      count_next = count_q - 1'b1;
    end
    holds_exp_next = store ? store_exp : holds_exp_q;
    snaps_next     = holds_exp_next ? '0 : count_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_waiting_q <= 1'b0;
      exp_waiting_q  <= 1'b0;
      reserved_q     <= 1'b0;
      final_q        <= 1'b0;
      full_q         <= 1'b0;
      done_q         <= 1'b0;
    end else if (clear_i) begin
      snap_waiting_q <= 1'b0;
      exp_waiting_q  <= 1'b0;
      reserved_q     <= 1'b0;
      final_q        <= 1'b0;
      full_q         <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      snap_waiting_q <= !holds_exp_next && (count_next != '0);
      exp_waiting_q  <= holds_exp_next && (count_next != '0);
      if (reserve_i) begin
        reserved_q <= 1'b1;
      end else if (push_i) begin
        reserved_q <= 1'b0;
      end
      if (push_i && push_last_i) begin
        final_q <= 1'b1;
      end
      full_q <= ((snaps_next + COUNT_W'(reserve_i || (reserved_q && !push_i)))
                 >= COUNT_W'(SIG_DEPTH));
      done_q <= final_q && (snaps_next == '0) && !compare && !cmp_valid_q && !push_i;
    end
  end

  assign exp_credit_o   = credit_q;
  assign full_o         = full_q;
  assign fail_o         = fail_q;
  assign fail_window_o  = fail_window_q;
  assign windows_o      = windows_q;
  assign compared_all_o = done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_no_snap_overflow, push_i && !compare |-> count_q < COUNT_W'(SIG_DEPTH) || pop,
              clk_i, rst_ni)
  `LHS_ASSERT(a_no_exp_overflow, exp_valid_i && !compare |-> count_q < COUNT_W'(SIG_DEPTH) || pop,
              clk_i, rst_ni)
  `LHS_ASSERT(a_snap_waiting, snap_waiting_q == (!holds_exp_q && (count_q != '0)), clk_i, rst_ni)
  `LHS_ASSERT(a_exp_waiting, exp_waiting_q == (holds_exp_q && (count_q != '0)), clk_i, rst_ni)
  `LHS_ASSERT(a_push_reserved, push_i |-> reserved_q, clk_i, rst_ni)
  `LHS_ASSERT(a_one_reservation, reserve_i |-> !reserved_q, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN(a_status_known, {full_q, fail_q, done_q, credit_q}, clk_i, rst_ni)

endmodule

// =============================================================================
// lhs_mem_port.sv
// Gated memory and repair ports of the partition
// =============================================================================

`include "lhs_assert.svh"

module lhs_mem_port
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic por_ni,

  // Engine reset synchronized on assertion and release
  input logic rep_rst_ni,

  // Scan permission of the partition sequencer, and the abort of the test
  input logic gate_i,
  input logic stop_i,

  // Session events of the sequencer
  input logic abort_i,
  input logic mem_start_i,

  // Memory BIST unit, from its registers
  input logic                  mem_en_i,
  input logic [ MEM_IDX_W-1:0] mem_id_i,
  input logic [MEM_ADDR_W-1:0] mem_addr_i,
  input logic                  mem_we_i,
  input logic                  mem_re_i,
  input logic [MEM_DATA_W-1:0] mem_wdata_i,
  input logic                  rep_we_i,
  input logic [ MEM_IDX_W-1:0] rep_id_i,
  input logic [  REPAIR_W-1:0] rep_data_i,
  input logic                  rep_new_i,
  input logic                  rep_verified_i,

  // Partition
  output logic                  mem_en_o,
  output logic [ MEM_IDX_W-1:0] mem_id_o,
  output logic [MEM_ADDR_W-1:0] mem_addr_o,
  output logic                  mem_we_o,
  output logic                  mem_re_o,
  output logic [MEM_DATA_W-1:0] mem_wdata_o,
  output logic                  rep_we_o,
  output logic [ MEM_IDX_W-1:0] rep_id_o,
  output logic [  REPAIR_W-1:0] rep_data_o,

  // A repair write is between the unit and the partition
  output logic rep_busy_o,

  // Unverified-repair flag, power-on reset domain
  output logic unverified_o
);

  // ===========================================================================
  // Repair request
  // ===========================================================================

  // The unit's registers and the sequencer events fall with the asynchronous
  // engine reset, so a reset just before the capture edge can leave a torn
  // word in this stage. The word therefore waits here until the synchronized
  // copy of the reset has sampled the engine reset one edge after the
  // capture: a reset that could tear the capture has been seen by then, and
  // the write is dropped whole. The unit holds off until the port is idle
  // again. The word is taken only with the unit's write, which is a one-cycle
  // pulse, so it stays put while it waits. A stop clears every write still in
  // these stages, whole, so such a write never counts as loaded.
  localparam int unsigned REQ_WAIT = 3;

  logic [ REQ_WAIT-1:0] req_valid_q;
  logic [MEM_IDX_W-1:0] req_id_q;
  logic [ REPAIR_W-1:0] req_data_q;
  logic                 req_new_q;
  logic                 verified_q;
  logic                 abort_q;
  logic                 mem_start_q;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      req_valid_q <= '0;
      verified_q  <= 1'b0;
      abort_q     <= 1'b0;
      mem_start_q <= 1'b0;
    end else if (!rep_rst_ni) begin
      req_valid_q <= '0;
      verified_q  <= 1'b0;
      abort_q     <= 1'b0;
      mem_start_q <= 1'b0;
    end else begin
      req_valid_q <= stop_i ? '0 : {req_valid_q[REQ_WAIT-2:0], rep_we_i};
      verified_q  <= rep_verified_i;
      abort_q     <= abort_i;
      mem_start_q <= mem_start_i;
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      req_id_q   <= '0;
      req_data_q <= '0;
      req_new_q  <= 1'b0;
    end else if (!rep_rst_ni) begin
      req_id_q   <= '0;
      req_data_q <= '0;
      req_new_q  <= 1'b0;
    end else if (rep_we_i) begin
      req_id_q   <= rep_id_i;
      req_data_q <= rep_data_i;
      req_new_q  <= rep_new_i;
    end
  end

  // ===========================================================================
  // Repair registers
  // ===========================================================================

  // The partition's repair registers must never see a torn write, so these
  // flops sit on the ungated clock and only the power-on reset clears them
  // at once. Their inputs come from flops alone, so they change only at
  // clock edges.
  logic                 rep_we_q;
  logic                 rep_we_d;
  logic [MEM_IDX_W-1:0] rep_id_q;
  logic [MEM_IDX_W-1:0] rep_id_d;
  logic [ REPAIR_W-1:0] rep_data_q;
  logic [ REPAIR_W-1:0] rep_data_d;
  logic                 rep_new_q;
  logic                 rep_new_d;

  assign rep_we_d   = req_valid_q[REQ_WAIT-1] && rep_rst_ni;
  assign rep_id_d   = req_id_q & {MEM_IDX_W{rep_we_d}};
  assign rep_data_d = req_data_q & {REPAIR_W{rep_we_d}};
  assign rep_new_d  = req_new_q && rep_we_d;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      rep_we_q   <= 1'b0;
      rep_id_q   <= '0;
      rep_data_q <= '0;
      rep_new_q  <= 1'b0;
    end else begin
      rep_we_q   <= rep_we_d;
      rep_id_q   <= rep_id_d;
      rep_data_q <= rep_data_d;
      rep_new_q  <= rep_new_d;
    end
  end

  assign rep_busy_o = (|req_valid_q) || rep_we_q;

  // ===========================================================================
  // Unverified repair words
  // ===========================================================================

  // One bit per memory whose repair register holds a new word that no verify
  // pass has passed. The bits survive the engine reset, like the collar's
  // registers, and only a write of the memory's prior word or a clean verify
  // pass clears one. The verify pulse belongs to the memory of the latest
  // new word. A write still in the request stages at the abort reaches the
  // collar a few edges later, so the abort is kept until the next memory
  // START and the flag follows the words loaded after it too.
  logic [  MEM_MAX-1:0] pending_q;
  logic [  MEM_MAX-1:0] pending_d;
  logic [MEM_IDX_W-1:0] current_q;
  logic [MEM_IDX_W-1:0] current_d;
  logic                 aborted_q;
  logic                 aborted_d;
  logic                 unverified_q;
  logic                 unverified_d;
  logic                 loaded;

  assign loaded = rep_we_q && gate_i;

  always_comb begin
    pending_d = pending_q;
    if (verified_q) begin
      pending_d[current_q] = 1'b0;
    end
    if (loaded) begin
      pending_d[rep_id_q] = rep_new_q;
    end

    current_d = (loaded && rep_new_q) ? rep_id_q : current_q;

    // A session aborted for any cause but the engine's own reset
    aborted_d = (aborted_q || abort_q) && !mem_start_q;

    if (aborted_d && (pending_d != '0)) begin
      unverified_d = 1'b1;
    end else if (mem_start_q) begin
      unverified_d = 1'b0;
    end else begin
      unverified_d = unverified_q;
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      pending_q    <= '0;
      current_q    <= '0;
      aborted_q    <= 1'b0;
      unverified_q <= 1'b0;
    end else begin
      pending_q    <= pending_d;
      current_q    <= current_d;
      aborted_q    <= aborted_d;
      unverified_q <= unverified_d;
    end
  end

  assign unverified_o = unverified_q;

  // ===========================================================================
  // Sequencer gate
  // ===========================================================================

  // The gate follows scan enable: permission and the acknowledge, both from
  // flops, so every output is a flop gated at the pin. The enable stays high
  // for a repair write still in flight when an abort stops the unit, and
  // drops at once with the engine reset as the memory outputs do.
  assign mem_en_o     = (mem_en_i || (rep_we_q && rst_ni)) && gate_i;
  assign mem_id_o     = mem_id_i & {MEM_IDX_W{gate_i}};
  assign mem_addr_o   = mem_addr_i & {MEM_ADDR_W{gate_i}};
  assign mem_we_o     = mem_we_i & gate_i;
  assign mem_re_o     = mem_re_i & gate_i;
  assign mem_wdata_o  = mem_wdata_i & {MEM_DATA_W{gate_i}};
  assign rep_we_o     = rep_we_q & gate_i;
  assign rep_id_o     = rep_id_q & {MEM_IDX_W{gate_i}};
  assign rep_data_o   = rep_data_q & {REPAIR_W{gate_i}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic mem_op;

  assign mem_op = mem_we_o || mem_re_o;

  // Memory port
  `LHS_ASSERT(a_one_operation, !(mem_we_o && mem_re_o), clk_i, rst_ni)
  `LHS_ASSERT(
      a_idle_when_disabled,
      !mem_en_o |-> !mem_op && (mem_id_o == '0) && (mem_addr_o == '0) && (mem_wdata_o == '0),
      clk_i, rst_ni)
  `LHS_ASSERT(a_zero_without_operation, !mem_op |-> (mem_addr_o == '0) && (mem_wdata_o == '0),
              clk_i, rst_ni)
  `LHS_ASSERT(a_id_stable_between_operations, mem_op && $past(mem_op) |-> $stable(mem_id_o), clk_i,
              rst_ni)

  // Repair port
  `LHS_ASSERT(a_repair_alone, rep_we_o |-> mem_en_o && !mem_op, clk_i, rst_ni)
  `LHS_ASSERT(a_repair_zero_between, !rep_we_o |-> (rep_id_o == '0) && (rep_data_o == '0), clk_i,
              por_ni)
  `LHS_ASSERT(a_repair_reset_ends,
              !rep_rst_ni |=> !rep_we_q && (rep_id_q == '0) && (rep_data_q == '0), clk_i, por_ni)
  `LHS_ASSERT(a_repair_one_cycle, rep_we_q |=> !rep_we_q, clk_i, por_ni)
  `LHS_ASSERT(a_repair_one_at_a_time, rep_we_i |-> !rep_busy_o, clk_i, rep_rst_ni)

  // The unit issues no operation while a repair write is on its way, so the
  // next operation always sees the new repair
  `LHS_ASSERT(a_no_operation_in_write, (|req_valid_q) || rep_we_q |-> !mem_we_i && !mem_re_i,
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // The inputs of the repair registers and of the power-on reset domain move
  // only at rising edges. The value at each rising edge must equal the value
  // held at the falling edge before it, which an engine reset in the second
  // half of the cycle would break. The engine testbench covers the first half.
  localparam int unsigned REP_IN_W = 4 + MEM_IDX_W + REPAIR_W + MEM_MAX + MEM_IDX_W;

  logic [REP_IN_W-1:0] rep_in;
  logic [REP_IN_W-1:0] rep_in_fall;
  logic                fall_seen;

  assign rep_in = {
    rep_we_d, rep_new_d, rep_id_d, rep_data_d, pending_d, current_d, aborted_d, unverified_d
  };

  always_ff @(negedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      rep_in_fall <= '0;
      fall_seen   <= 1'b0;
    end else begin
      rep_in_fall <= rep_in;
      fall_seen   <= 1'b1;
    end
  end

  `LHS_ASSERT(a_repair_inputs_at_edges, fall_seen |-> rep_in == rep_in_fall, clk_i, por_ni)
`endif

endmodule

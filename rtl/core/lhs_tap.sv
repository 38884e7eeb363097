// =============================================================================
// lhs_tap.sv
// TAP with register access and SIB chain
// =============================================================================

`include "lhs_assert.svh"

module lhs_tap
  import lhs_pkg::*;
  import lhs_tap_pkg::*;
#(
  parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
  // Test clock domain
  input  logic tck_i,
  input  logic trst_ni,
  input  logic tms_i,
  input  logic tdi_i,
  output logic tdo_o,
  output logic tdo_en_o,

  // Central domain
  input logic clk_i,
  input logic rst_ni,

  // Register access
  output logic                  tap_req_o,
  output logic                  tap_write_o,
  output logic [APB_ADDR_W-1:0] tap_addr_o,
  output logic [          31:0] tap_wdata_o,
  input  logic [          31:0] tap_rdata_i,
  input  logic                  tap_err_i,
  input  logic                  tap_done_i,
  output logic                  tap_lock_o,

  // Engine debug segments
  output lhs_dbg_req_t [NUM_PART-1:0] dbg_req_o,
  input  logic         [NUM_PART-1:0] dbg_tdo_i
);

  // ===========================================================================
  // Controller and instruction register
  // ===========================================================================

  tap_state_e            state;
  logic       [IR_W-1:0] ir_shift_q;
  logic       [IR_W-1:0] ir_q;
  logic                  lock_q;

  lhs_tap_ctrl u_tap_ctrl (
    .tck_i  (tck_i),
    .trst_ni(trst_ni),
    .tms_i  (tms_i),
    .state_o(state)
  );

  // The register lock gets a flop of its own, loaded at the same edge as ir_q,
  // because it crosses into the central domain. A decode of ir_q can pulse
  // while its bits settle (0x09 to 0x00, for one), and the synchronizer there
  // could catch the pulse.
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_shift_q <= IR_CAPTURE;
      ir_q       <= IR_IDCODE;
      lock_q     <= 1'b0;
    end else begin
      unique case (state)
        TAP_RESET: begin
          ir_q   <= IR_IDCODE;
          lock_q <= 1'b0;
        end
        TAP_CAPTURE_IR: ir_shift_q <= IR_CAPTURE;
        TAP_SHIFT_IR:   ir_shift_q <= {tdi_i, ir_shift_q[IR_W-1:1]};
        TAP_UPDATE_IR: begin
          ir_q   <= ir_shift_q;
          lock_q <= ir_shift_q == IR_REG_ACCESS;
        end
        default:        ;
      endcase
    end
  end

  // Every code without a register of its own selects the bypass register
  logic sel_idcode;
  logic sel_reg;
  logic sel_sib;

  assign sel_idcode = ir_q == IR_IDCODE;
  assign sel_reg    = ir_q == IR_REG_ACCESS;
  assign sel_sib    = ir_q == IR_SIB_SELECT;

  // ===========================================================================
  // Register access, test clock side
  // ===========================================================================

  tap_reg_dr_t        dr_q;
  logic               bypass_q;
  logic               busy_q;
  logic               valid_q;
  logic               error_q;
  logic        [31:0] result_q;
  logic               src_ready;
  logic               src_done;
  tap_resp_t          src_resp;
  logic               central_busy_sync;
  logic               access_busy;
  logic               start;

  assign access_busy = busy_q || !src_ready || central_busy_sync;
  assign start       = sel_reg && (state == TAP_UPDATE_DR) && !access_busy;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      dr_q     <= '0;
      bypass_q <= 1'b0;
    end else begin
      if (state == TAP_CAPTURE_DR) begin
        bypass_q <= 1'b0;
        if (sel_idcode) begin
          dr_q <= tap_reg_dr_t'({13'd0, IDCODE});
        end else if (sel_reg) begin
          dr_q <= tap_reg_dr_t'({10'd0, error_q, access_busy, valid_q, result_q});
        end
      end
      if (state == TAP_SHIFT_DR) begin
        bypass_q <= tdi_i;
        if (sel_idcode) begin
          dr_q.data <= {tdi_i, dr_q.data[31:1]};
        end else if (sel_reg) begin
          dr_q <= tap_reg_dr_t'({tdi_i, dr_q[REG_DR_W-1:1]});
        end
      end
    end
  end

  // Test-Logic-Reset reached through TMS cannot cancel the crossing, so the
  // result of an access then in flight is marked for discarding.
  logic discard_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      busy_q    <= 1'b0;
      valid_q   <= 1'b0;
      error_q   <= 1'b0;
      discard_q <= 1'b0;
      result_q  <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      valid_q <= 1'b0;
      error_q <= 1'b0;
    end else if (src_done && busy_q) begin
      busy_q    <= 1'b0;
      valid_q   <= !discard_q && (state != TAP_RESET);
      discard_q <= 1'b0;
      if (!discard_q && (state != TAP_RESET)) begin
        result_q <= src_resp.data;
        error_q  <= src_resp.error;
      end
    end else if (state == TAP_RESET) begin
      valid_q   <= 1'b0;
      error_q   <= 1'b0;
      discard_q <= busy_q;
    end
  end

  // ===========================================================================
  // Crossings
  // ===========================================================================

  tap_reg_dr_t dst_data;
  logic        dst_valid;
  logic        issued_q;
  logic        lock_sync;

  tap_resp_t   dst_resp;

  assign dst_resp.error = tap_err_i;
  assign dst_resp.data  = tap_rdata_i;

  // The central clock is six times faster than TCK, so one TCK cycle with the
  // request low is enough for the central side to see it fall.
  lhs_hs_sync #(
    .WIDTH     ($bits(tap_reg_dr_t)),
    .RESP_WIDTH($bits(tap_resp_t)),
    .GAP_CYCLES(1)
  ) u_access_sync (
    .src_clk_i  (tck_i),
    .src_rst_ni (trst_ni),
    .src_valid_i(start),
    .src_data_i (dr_q),
    .src_ready_o(src_ready),
    .src_done_o (src_done),
    .src_resp_o (src_resp),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_valid_o(dst_valid),
    .dst_data_o (dst_data),
    .dst_ready_i(tap_done_i),
    .dst_resp_i (dst_resp)
  );

  // A request offered centrally blocks new accesses on the test clock side.
  // After a TAP reset this keeps a new request from meeting the answer to one
  // that the reset cut off.
  lhs_sync u_busy_sync (
    .clk_i (tck_i),
    .rst_ni(trst_ni),
    .d_i   (dst_valid),
    .q_o   (central_busy_sync)
  );

  lhs_sync u_lock_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (lock_q),
    .q_o   (lock_sync)
  );

  // ===========================================================================
  // Register access, central side
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else if (tap_done_i) begin
      issued_q <= 1'b0;
    end else if (tap_req_o) begin
      issued_q <= 1'b1;
    end
  end

  assign tap_req_o   = dst_valid && !issued_q;
  assign tap_write_o = dst_data.write;
  assign tap_addr_o  = dst_data.addr;
  assign tap_wdata_o = dst_data.data;
  assign tap_lock_o  = lock_sync;

  // ===========================================================================
  // SIB chain
  // ===========================================================================

  // TDI enters at SIB 23 and TDO leaves after segment 0, so with every SIB
  // closed bit p of the scanned value is SIB p.
  logic [NUM_PART-1:0] sib_shift_q;
  logic [NUM_PART-1:0] sib_open_q;
  logic [NUM_PART-1:0] sib_after;
  logic [NUM_PART-1:0] sib_in;

  for (genvar p = 0; p < NUM_PART; p++) begin : g_sib
    assign sib_after[p] = sib_open_q[p] ? dbg_tdo_i[p] : sib_shift_q[p];
    if (p == NUM_PART - 1) begin : g_first
      assign sib_in[p] = tdi_i;
    end else begin : g_next
      assign sib_in[p] = sib_after[p+1];
    end

    assign dbg_req_o[p].select  = sel_sib && sib_open_q[p];
    assign dbg_req_o[p].capture = sel_sib && sib_open_q[p] && (state == TAP_CAPTURE_DR);
    assign dbg_req_o[p].shift   = sel_sib && sib_open_q[p] && (state == TAP_SHIFT_DR);
    assign dbg_req_o[p].update  = sel_sib && sib_open_q[p] && (state == TAP_UPDATE_DR);
    assign dbg_req_o[p].tdi     = sib_shift_q[p];
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      sib_shift_q <= '0;
      sib_open_q  <= '0;
    end else if (state == TAP_RESET) begin
      sib_open_q <= '0;
    end else if (sel_sib) begin
      unique case (state)
        TAP_CAPTURE_DR: sib_shift_q <= sib_open_q;
        TAP_SHIFT_DR:   sib_shift_q <= sib_in;
        TAP_UPDATE_DR:  sib_open_q <= sib_shift_q;
        default:        ;
      endcase
    end
  end

  // ===========================================================================
  // TDO on the falling edge
  // ===========================================================================

  logic tdo_d;
  logic tdo_q;
  logic tdo_en_q;

  always_comb begin
    if (state == TAP_SHIFT_IR) begin
      tdo_d = ir_shift_q[0];
    end else if (sel_idcode || sel_reg) begin
      tdo_d = dr_q.data[0];
    end else if (sel_sib) begin
      tdo_d = sib_after[0];
    end else begin
      tdo_d = bypass_q;
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= tdo_d;
      tdo_en_q <= (state == TAP_SHIFT_IR) || (state == TAP_SHIFT_DR);
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_en_o = tdo_en_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_lock_is_reg_access, lock_q == sel_reg, tck_i, trst_ni)
  `LHS_ASSERT(a_start_idle, !start || !busy_q, tck_i, trst_ni)
  `LHS_ASSERT(a_error_with_valid, !error_q || valid_q, tck_i, trst_ni)
  `LHS_ASSERT(a_done_expected, !tap_done_i || issued_q, clk_i, rst_ni)
  `LHS_ASSERT(a_done_offered, !tap_done_i || dst_valid, clk_i, rst_ni)
  `LHS_ASSERT(a_sib_reset, (state != TAP_IDLE) || !$past(state == TAP_RESET) || (sib_open_q == '0),
              tck_i, trst_ni)

endmodule

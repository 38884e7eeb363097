// =============================================================================
// lhs_log.sv
// Result record ring writer, events and RAS reports
// =============================================================================

`include "lhs_assert.svh"

module lhs_log
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Records from the session table. A memory record is not a session record.
  input  logic        rec_valid_i,
  input  lhs_record_t rec_i,
  input  logic        rec_memory_i,
  output logic        rec_ready_o,

  // Record writes through the AXI manager
  output logic                       wr_req_valid_o,
  output logic [     AXI_ADDR_W-1:0] wr_req_addr_o,
  output logic [RECORD_BEATS*64-1:0] wr_req_data_o,
  input  logic                       wr_req_ready_i,
  input  logic                       wr_resp_valid_i,
  input  logic                       wr_resp_err_i,

  // Ring configuration and head
  input  lhs_cfg_t        cfg_i,
  output logic     [15:0] ring_head_o,

  // RAS reports
  output logic     ras_valid_o,
  input  logic     ras_ready_i,
  output lhs_ras_t ras_data_o,

  // Events
  output logic record_written_o,
  output logic session_done_o,
  output logic session_fail_o,
  output logic record_lost_o
);

  localparam int unsigned INFLIGHT = 4;
  localparam int unsigned INFLIGHT_W = 2;
  localparam int unsigned RAS_DEPTH = 8;
  localparam int unsigned RAS_PTR_W = 3;
  localparam int unsigned RAS_CNT_W = 4;

  // ===========================================================================
  // Ring pointers
  // ===========================================================================

  logic [15:0] head_q;
  logic [15:0] issue_q;
  logic [15:0] issue_next;
  logic [15:0] head_next;
  logic        ring_room;

  function automatic logic [15:0] ring_step(input logic [15:0] ptr, input logic [15:0] size);
    return ((17'(ptr) + 17'd1) >= 17'(size)) ? 16'd0 : (ptr + 16'd1);
  endfunction

  // The ring holds at most size - 1 records, so head == tail always means empty
  assign issue_next = ring_step(issue_q, cfg_i.ring_size);
  assign head_next  = ring_step(head_q, cfg_i.ring_size);
  assign ring_room  = (cfg_i.ring_size >= 16'd2) && (issue_next != cfg_i.ring_tail);

  // A new ring base or size restarts the ring at slot 0
  logic [          15:0] size_q;
  logic [AXI_ADDR_W-6:0] base_q;
  logic                  ring_change;

  assign ring_change = (cfg_i.ring_size != size_q) || (cfg_i.ring_base[AXI_ADDR_W-1:5] != base_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= '0;
      base_q <= '0;
    end else begin
      size_q <= cfg_i.ring_size;
      base_q <= cfg_i.ring_base[AXI_ADDR_W-1:5];
    end
  end

  // ===========================================================================
  // Records in flight
  // ===========================================================================

  log_flight_t [  INFLIGHT-1:0] flight_q;
  logic        [INFLIGHT_W-1:0] flight_wptr_q;
  logic        [INFLIGHT_W-1:0] flight_rptr_q;
  logic        [  INFLIGHT_W:0] flight_count_q;
  log_flight_t                  done_rec;
  logic                         done_fail;

  // ===========================================================================
  // RAS report queue
  // ===========================================================================

  // Every record in flight reserves the queue entries that its response can
  // produce, because a write response cannot be held back.
  lhs_ras_t    [ RAS_DEPTH-1:0] ras_q;
  logic        [ RAS_PTR_W-1:0] ras_wptr_q;
  logic        [ RAS_PTR_W-1:0] ras_rptr_q;
  logic        [ RAS_CNT_W-1:0] ras_count_q;
  logic        [ RAS_CNT_W-1:0] ras_reserved_q;
  logic        [   RAS_CNT_W:0] ras_used;
  logic                         ras_pop;

  assign ras_used = (RAS_CNT_W + 1)'(ras_count_q) + (RAS_CNT_W + 1)'(ras_reserved_q);
  assign ras_pop  = ras_valid_o && ras_ready_i;

  // ===========================================================================
  // Record acceptance and write request
  // ===========================================================================

  logic                  wr_valid_q;
  logic                  take;
  logic [ RAS_CNT_W-1:0] take_need;
  logic [AXI_ADDR_W-1:0] slot_addr;

  assign rec_ready_o = !wr_valid_q && ring_room && !ring_change &&
                       (flight_count_q < (INFLIGHT_W + 1)'(INFLIGHT)) &&
                       (ras_used <= (RAS_CNT_W + 1)'(RAS_DEPTH - 2));
  assign take = rec_valid_i && rec_ready_o;

  // A memory record sends no report
  always_comb begin
    take_need = '0;
    if (!rec_memory_i) begin
      take_need = (rec_i.status != STATUS_PASS) ? RAS_CNT_W'(2) : RAS_CNT_W'(1);
    end
  end
  assign slot_addr = {cfg_i.ring_base[AXI_ADDR_W-1:5], 5'd0} + {11'd0, issue_q, 5'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q    <= 1'b0;
      wr_req_addr_o <= '0;
    end else begin
      if (take) begin
        wr_valid_q    <= 1'b1;
        wr_req_addr_o <= slot_addr;
      end else if (wr_req_ready_i) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      wr_req_data_o <= rec_i;
    end
  end

  assign wr_req_valid_o = wr_valid_q;

  // ===========================================================================
  // Write response
  // ===========================================================================

  assign done_rec       = flight_q[flight_rptr_q];
  assign done_fail      = !done_rec.memory && (done_rec.status != STATUS_PASS);

  lhs_ras_t  session_report;
  lhs_ras_t  lost_report;

  severity_e session_severity;

  // Severity of a session report. A case in a process rather than a function,
  // because line coverage counts no execution of a function's returns.
  always_comb begin
    case (done_rec.status)
      STATUS_BAD_DESCRIPTOR, STATUS_QUIESCE_TIMEOUT: session_severity = SEV_WARN;
      STATUS_SOFTWARE_ABORT:                         session_severity = SEV_INFO;
      STATUS_INVALID_STATE:                          session_severity = SEV_FATAL;
      default:                                       session_severity = SEV_ERROR;
    endcase
  end

  always_comb begin
    session_report            = '0;
    session_report.severity   = session_severity;
    session_report.part       = done_rec.part;
    session_report.event_code = RAS_SESSION;
    session_report.status     = done_rec.status;
    session_report.tag        = done_rec.tag;
    session_report.info       = done_rec.slot;

    lost_report               = session_report;
    lost_report.severity      = SEV_ERROR;
    lost_report.event_code    = RAS_RECORD_LOST;
  end

  logic                 push_session;
  logic                 push_lost;
  logic [RAS_CNT_W-1:0] push_count;
  logic [RAS_CNT_W-1:0] done_need;

  assign push_session = wr_resp_valid_i && done_fail;
  assign push_lost    = wr_resp_valid_i && wr_resp_err_i && !done_rec.memory;
  assign push_count   = RAS_CNT_W'(push_session) + RAS_CNT_W'(push_lost);

  always_comb begin
    done_need = '0;
    if (!done_rec.memory) begin
      done_need = done_fail ? RAS_CNT_W'(2) : RAS_CNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q           <= '0;
      issue_q          <= '0;
      flight_q         <= '0;
      flight_wptr_q    <= '0;
      flight_rptr_q    <= '0;
      flight_count_q   <= '0;
      ras_q            <= '0;
      ras_wptr_q       <= '0;
      ras_rptr_q       <= '0;
      ras_count_q      <= '0;
      ras_reserved_q   <= '0;
      record_written_o <= 1'b0;
      session_done_o   <= 1'b0;
      session_fail_o   <= 1'b0;
      record_lost_o    <= 1'b0;
    end else begin
      // Issue
      if (ring_change) begin
        issue_q <= '0;
      end else if (take) begin
        issue_q <= issue_next;
      end
      if (take) begin
        flight_q[flight_wptr_q].memory <= rec_memory_i;
        flight_q[flight_wptr_q].part   <= rec_i.part;
        flight_q[flight_wptr_q].tag    <= rec_i.tag;
        flight_q[flight_wptr_q].status <= rec_i.status;
        flight_q[flight_wptr_q].slot   <= issue_q[11:0];
        flight_wptr_q                  <= flight_wptr_q + INFLIGHT_W'(1);
      end

      // Response
      if (ring_change) begin
        head_q <= '0;
      end else if (wr_resp_valid_i) begin
        head_q <= head_next;
      end
      if (wr_resp_valid_i) begin
        flight_rptr_q <= flight_rptr_q + INFLIGHT_W'(1);
      end
      flight_count_q <= flight_count_q + (INFLIGHT_W + 1)'(take) - (INFLIGHT_W + 1)'(wr_resp_valid_i);

      record_written_o <= wr_resp_valid_i;
      session_done_o <= wr_resp_valid_i && !done_rec.memory;
      session_fail_o <= push_session;
      record_lost_o <= wr_resp_valid_i && wr_resp_err_i;

      // Reports, session report first
      if (push_session) begin
        ras_q[ras_wptr_q] <= session_report;
      end
      if (push_lost) begin
        ras_q[ras_wptr_q+RAS_PTR_W'(push_session)] <= lost_report;
      end
      ras_wptr_q <= ras_wptr_q + RAS_PTR_W'(push_count);
      ras_rptr_q <= ras_rptr_q + RAS_PTR_W'(ras_pop);
      ras_count_q <= ras_count_q + push_count - RAS_CNT_W'(ras_pop);
      ras_reserved_q <= ras_reserved_q + (take ? take_need : '0) - (wr_resp_valid_i ? done_need : '0);
    end
  end

  assign ring_head_o = head_q;
  assign ras_valid_o = (ras_count_q != '0);
  assign ras_data_o  = ras_q[ras_rptr_q];

  // Only the ring fields of the configuration are used here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.wait_bound, cfg_i.cgroup, cfg_i.ring_base[4:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_resp_in_flight, !wr_resp_valid_i || (flight_count_q != '0), clk_i, rst_ni)
  `LHS_ASSERT(a_ras_no_overflow, ras_used <= (RAS_CNT_W + 1)'(RAS_DEPTH), clk_i, rst_ni)
  `LHS_ASSERT(a_ras_covered, !wr_resp_valid_i || (push_count <= done_need), clk_i, rst_ni)
  `LHS_ASSERT(a_ras_stable, (ras_valid_o && !ras_ready_i) |=> (ras_valid_o && $stable(ras_data_o)),
              clk_i, rst_ni)
  `LHS_ASSERT(a_wr_stable, (wr_req_valid_o && !wr_req_ready_i) |=> (wr_req_valid_o && $stable
                           (wr_req_addr_o)), clk_i, rst_ni)
  `LHS_ASSERT(a_rec_stable, (rec_valid_i && !rec_ready_o) |=> rec_valid_i, clk_i, rst_ni)
  `LHS_ASSERT(a_no_change_in_flight, !ring_change || (flight_count_q == '0), clk_i, rst_ni)

endmodule

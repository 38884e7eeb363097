// =============================================================================
// lhs_regs.sv
// APB4 register file, command queue and interrupts
// =============================================================================

`include "lhs_assert.svh"

module lhs_regs
  import lhs_pkg::*;
  import lhs_regs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [             2:0] pprot_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // Register access from the TAP
  input  logic                  tap_req_i,
  input  logic                  tap_write_i,
  input  logic [APB_ADDR_W-1:0] tap_addr_i,
  input  logic [          31:0] tap_wdata_i,
  output logic [          31:0] tap_rdata_o,
  output logic                  tap_err_o,
  output logic                  tap_done_o,
  input  logic                  tap_lock_i,

  // Configuration and tables
  output lhs_cfg_t    cfg_o,
  output lhs_tables_t tables_o,
  output lhs_tables_t shadow_o,
  output logic        commit_pending_o,
  input  logic        commit_apply_i,

  // Command queue
  output logic     [QUEUE_DEPTH-1:0]                  q_valid_o,
  output lhs_cmd_t [QUEUE_DEPTH-1:0]                  q_cmd_o,
  output logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older_o,
  output logic     [QUEUE_DEPTH-1:0]                  q_alloc_o,
  input  logic                                        q_remove_i,
  input  logic     [QUEUE_IDX_W-1:0]                  q_remove_idx_i,
  input  logic     [QUEUE_DEPTH-1:0]                  q_inflight_i,

  // Software abort and release
  output logic              sw_abort_o,
  output logic [PART_W-1:0] sw_abort_part_o,
  output logic              sw_release_o,
  output logic [PART_W-1:0] sw_release_part_o,

  // Status inputs
  input lhs_part_status_t [NUM_PART-1:0]             part_status_i,
  input logic             [NUM_PART-1:0]             unverified_i,
  input lhs_pwr_status_t                             pwr_status_i,
  input logic             [NUM_PART-1:0][COST_W-1:0] part_tokens_i,
  input logic             [        15:0]             ring_head_i,
  input lhs_events_t                                 events_i,

  // Interrupt and fault
  output logic irq_o,
  output logic fault_o
);

  // ===========================================================================
  // Access port shared by APB and the TAP
  // ===========================================================================

  logic                    pready_q;
  logic [            31:0] prdata_q;
  logic                    pslverr_q;
  logic                    apb_exec;

  logic                    tap_pend_q;
  logic                    tap_write_q;
  logic [  APB_ADDR_W-1:0] tap_addr_q;
  logic [            31:0] tap_wdata_q;
  logic                    tap_exec;
  logic                    tap_done_q;
  logic [            31:0] tap_rdata_q;
  logic                    tap_err_q;

  logic                    apb_setup;
  logic                    apb_slot_q;
  logic                    apb_first_q;
  logic                    apb_psel_q;
  logic [  APB_ADDR_W-1:2] apb_addr_q;
  logic                    apb_write_q;
  logic [            31:0] apb_wdata_q;
  logic [APB_DATA_W/8-1:0] apb_strb_q;

  logic                    acc_valid;
  logic                    acc_write;
  logic [  APB_ADDR_W-1:0] acc_addr;
  logic [            31:0] acc_wdata;
  logic [            31:0] acc_mask;
  logic [            31:0] acc_wbits;
  logic [             9:0] acc_word;

  // Every APB transfer takes one wait state and executes in its first access
  // cycle. A TAP request waits for a cycle in which no APB transfer executes.
  //
  // The execution is known from flops, because the cycle after a setup cycle
  // is always the first access cycle. Taking it from PENABLE would put the
  // late APB inputs in front of the queue push and every register write.
  // In the first cycle after reset a transfer executes if PSEL was high in
  // the last cycle of reset (REG-2), which apb_psel_q holds.
  assign apb_exec  = apb_slot_q && (!apb_first_q || apb_psel_q);
  assign tap_exec  = tap_pend_q && !apb_exec && !apb_slot_q;

  // The setup cycle stages the address, write flag, data and strobes, which
  // stay stable up to the execution edge. The staging flops have no reset, so
  // a setup cycle held in reset is still captured. apb_slot_q marks
  // the cycle after a setup cycle, which is the first access cycle, and the
  // first cycle after reset, where a held transfer executes.
  assign apb_setup = psel_i && !penable_i;

  always_ff @(posedge clk_i) begin
    apb_psel_q <= psel_i;
    if (apb_setup) begin
      apb_addr_q  <= paddr_i[APB_ADDR_W-1:2];
      apb_write_q <= pwrite_i;
      apb_wdata_q <= pwdata_i;
      apb_strb_q  <= pstrb_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_slot_q  <= 1'b1;
      apb_first_q <= 1'b1;
    end else begin
      apb_slot_q  <= apb_setup;
      apb_first_q <= 1'b0;
    end
  end

  // Only the execute enable comes from the APB inputs in the same cycle. The
  // read mux, the checks and the writes all take the staged address, so no
  // APB input reaches the 32-bit read select.
  assign acc_valid = (apb_exec && !tap_lock_i) || tap_exec;
  assign acc_write = apb_slot_q ? apb_write_q : tap_write_q;
  // Byte address bits 1:0 are ignored
  assign acc_addr  = {apb_slot_q ? apb_addr_q : tap_addr_q[APB_ADDR_W-1:2], 2'b00};
  assign acc_wdata = apb_slot_q ? apb_wdata_q : tap_wdata_q;
  assign acc_word  = acc_addr[APB_ADDR_W-1:2];

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      acc_mask[8*b+:8] = (apb_slot_q ? apb_strb_q[b] : 1'b1) ? 8'hFF : 8'h00;
    end
  end

  assign acc_wbits = acc_wdata & acc_mask;

  // ===========================================================================
  // Register state
  // ===========================================================================

  lhs_cfg_t                        cfg_q;
  logic     [AXI_ADDR_W-1:6]       cmd_addr_q;
  logic                            commit_pending;
  logic     [     IRQ_W-1:0]       irq_status;
  logic     [     IRQ_W-1:0]       irq_enable;
  logic     [   FAULT_W-1:0]       fault_status;
  logic     [   FAULT_W-1:0]       fault_enable;
  logic     [  NUM_PART-1:0]       unverified_q;

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic                            push;
  lhs_cmd_t                        push_cmd;
  logic                            cancel;
  logic                            cancel_conflict;
  logic                            queue_full;
  logic     [ QUEUE_IDX_W:0]       queue_count;
  logic     [  NUM_PART-1:0]       period_wr;
  logic     [  NUM_PART-1:0][31:0] period;
  lhs_cmd_t [  NUM_PART-1:0]       template_cmd;
  logic     [          15:0]       trig_merged;
  logic     [          15:0]       trig_dropped;
  logic                            trig_drop;

  lhs_cmd_queue u_cmd_queue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .push_i           (push),
    .push_cmd_i       (push_cmd),
    .cancel_i         (cancel),
    .cancel_part_i    (acc_wbits[PART_W-1:0]),
    .cancel_conflict_o(cancel_conflict),
    .full_o           (queue_full),
    .count_o          (queue_count),
    .period_i         (period),
    .period_wr_i      (period_wr),
    .template_i       (template_cmd),
    .merged_o         (trig_merged),
    .dropped_o        (trig_dropped),
    .drop_o           (trig_drop),
    .q_valid_o        (q_valid_o),
    .q_cmd_o          (q_cmd_o),
    .q_older_o        (q_older_o),
    .q_alloc_o        (q_alloc_o),
    .q_remove_i       (q_remove_i),
    .q_remove_idx_i   (q_remove_idx_i),
    .q_inflight_i     (q_inflight_i)
  );

  // ===========================================================================
  // Read decode
  // ===========================================================================

  logic                rd_hit;
  logic                rd_writable;
  logic [        31:0] rd_value;
  logic [        32:0] shadow_read;
  logic [        32:0] force_read;
  logic [NUM_PART-1:0] held_mask;
  logic [NUM_PART-1:0] active_mask;
  logic [         4:0] part_index;
  logic                part_index_ok;
  logic                dec_hit;
  logic                dec_writable;

  assign part_index              = acc_word[4:0];
  assign part_index_ok           = part_index < 5'(NUM_PART);
  assign {dec_hit, dec_writable} = map_flags(acc_addr);

  // Per-partition read selects, written out so no index passes entry 23
  logic [31:0] template_cmd_read;
  logic [31:0] template_addr_read;
  logic [31:0] period_read;
  logic [31:0] part_status_read;
  logic [31:0] part_tokens_read;

  always_comb begin
    part_status_read = '0;
    part_tokens_read = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (part_index == 5'(p)) begin
        part_status_read = 32'(part_status_i[p]);
        part_tokens_read = 32'(part_tokens_i[p]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      held_mask[p]   = part_status_i[p].held;
      active_mask[p] = part_status_i[p].row != ROW_IDLE;
    end
  end

  always_comb begin
    rd_hit      = 1'b1;
    rd_writable = 1'b1;
    rd_value    = '0;
    unique case (acc_addr)
      ADDR_ID: begin
        rd_value    = ID_VALUE;
        rd_writable = 1'b0;
      end
      ADDR_VERSION: begin
        rd_value    = VERSION_VALUE;
        rd_writable = 1'b0;
      end
      ADDR_CTRL: rd_value = {31'd0, cfg_q.enable};
      ADDR_STATUS: begin
        rd_value = {
          19'd0,
          queue_count,
          cfg_q.enable,
          queue_count == '0,
          queue_full,
          tap_lock_i,
          pwr_status_i.grants_stopped,
          pwr_status_i.reserve_active,
          pwr_status_i.cut_active,
          commit_pending
        };
        rd_writable = 1'b0;
      end
      ADDR_IRQ_STATUS: rd_value = 32'(irq_status);
      ADDR_IRQ_ENABLE: rd_value = 32'(irq_enable);
      ADDR_FAULT_STATUS: rd_value = {28'd0, fault_status};
      ADDR_FAULT_ENABLE: rd_value = {28'd0, fault_enable};
      ADDR_CMD_ADDR: rd_value = {cmd_addr_q, 6'd0};
      ADDR_CMD_PUSH, ADDR_CMD_CANCEL, ADDR_ABORT, ADDR_RELEASE: rd_value = '0;
      ADDR_QUEUE_STATUS: begin
        rd_value    = {22'd0, queue_count == '0, queue_full, 3'd0, queue_count};
        rd_writable = 1'b0;
      end
      ADDR_HELD: begin
        rd_value    = {8'd0, held_mask};
        rd_writable = 1'b0;
      end
      ADDR_ACTIVE: begin
        rd_value    = {8'd0, active_mask};
        rd_writable = 1'b0;
      end
      ADDR_BUDGET: begin
        rd_value = {
          1'b0,
          pwr_status_i.level,
          2'd0,
          pwr_status_i.budget_acked,
          6'd0,
          pwr_status_i.budget_in_force
        };
        rd_writable = 1'b0;
      end
      ADDR_HELD_TOTAL: begin
        rd_value    = {14'd0, pwr_status_i.held_total};
        rd_writable = 1'b0;
      end
      ADDR_COMMIT: rd_value = {31'd0, commit_pending};
      ADDR_WAIT_BOUND: rd_value = {8'd0, cfg_q.wait_bound};
      ADDR_TRIG_MERGED: begin
        rd_value    = {16'd0, trig_merged};
        rd_writable = 1'b0;
      end
      ADDR_TRIG_DROPPED: begin
        rd_value    = {16'd0, trig_dropped};
        rd_writable = 1'b0;
      end
      ADDR_RING_BASE: rd_value = {cfg_q.ring_base[31:5], 5'd0};
      ADDR_RING_SIZE: rd_value = {16'd0, cfg_q.ring_size};
      ADDR_RING_HEAD: begin
        rd_value    = {16'd0, ring_head_i};
        rd_writable = 1'b0;
      end
      ADDR_RING_TAIL: rd_value = {16'd0, cfg_q.ring_tail};
      ADDR_UNVERIFIED: rd_value = 32'(unverified_q);
      default: begin
        if (shadow_read[32]) begin
          rd_value = shadow_read[31:0];
        end else if (force_read[32]) begin
          rd_value    = force_read[31:0];
          rd_writable = 1'b0;
        end else if (acc_word[9:3] == WORD_CGROUP[9:3]) begin
          rd_value = {8'd0, cfg_q.cgroup[acc_word[2:0]]};
        end else if ((acc_word[9:5] == BLOCK_TEMPLATE_CMD) && part_index_ok) begin
          rd_value = template_cmd_read;
        end else if ((acc_word[9:5] == BLOCK_TEMPLATE_ADDR) && part_index_ok) begin
          rd_value = template_addr_read;
        end else if ((acc_word[9:5] == BLOCK_PERIOD) && part_index_ok) begin
          rd_value = period_read;
        end else if ((acc_word[9:5] == BLOCK_PART_STATUS) && part_index_ok) begin
          rd_value    = part_status_read;
          rd_writable = 1'b0;
        end else if ((acc_word[9:5] == BLOCK_PART_TOKENS) && part_index_ok) begin
          rd_value    = part_tokens_read;
          rd_writable = 1'b0;
        end else begin
          rd_hit      = 1'b0;
          rd_writable = 1'b0;
        end
      end
    endcase
  end

  // ===========================================================================
  // Write checks
  // ===========================================================================

  logic             push_bad;
  logic             cancel_bad;
  logic             part_bad;
  logic             template_bad;
  logic [DIV_W-1:0] push_div;
  logic             wr_hit;
  logic             acc_err;
  logic             wr_err;
  logic             wr_ok;

  assign push_div = acc_wbits[20:16];
  assign part_bad = acc_wbits[PART_W-1:0] >= PART_W'(NUM_PART);
  assign push_bad        = queue_full || part_bad || (push_div < DIV_W'(DIV_MIN))
                           || (push_div > DIV_W'(DIV_MAX));
  assign cancel_bad = part_bad || cancel_conflict;

  always_comb begin
    acc_err = !rd_hit || (acc_write && !rd_writable);
    if (acc_write && rd_hit) begin
      unique case (acc_addr)
        ADDR_CMD_PUSH:            acc_err = push_bad;
        ADDR_CMD_CANCEL:          acc_err = cancel_bad;
        ADDR_ABORT, ADDR_RELEASE: acc_err = part_bad;
        default: begin
          if (acc_word[9:5] == BLOCK_TEMPLATE_CMD) begin
            acc_err = template_bad;
          end
        end
      endcase
    end
  end

  // The same checks at the staged address decide the write
  always_comb begin
    wr_err = !dec_hit || (acc_write && !dec_writable);
    if (acc_write && dec_hit) begin
      unique case (acc_addr)
        ADDR_CMD_PUSH:            wr_err = push_bad;
        ADDR_CMD_CANCEL:          wr_err = cancel_bad;
        ADDR_ABORT, ADDR_RELEASE: wr_err = part_bad;
        default: begin
          if (acc_word[9:5] == BLOCK_TEMPLATE_CMD) begin
            wr_err = template_bad;
          end
        end
      endcase
    end
  end

  assign wr_hit = acc_valid && acc_write;
  assign wr_ok  = wr_hit && !wr_err;

  assign push   = wr_ok && (acc_addr == ADDR_CMD_PUSH);
  assign cancel = wr_ok && (acc_addr == ADDR_CMD_CANCEL);

  always_comb begin
    push_cmd.kind       = sess_kind_e'(acc_wbits[12]);
    push_cmd.launch     = launch_e'(acc_wbits[13] && !acc_wbits[12]);
    push_cmd.desc_addr  = {cmd_addr_q, 6'd0};
    push_cmd.target_div = push_div;
    push_cmd.mode       = toggle_mode_e'(acc_wbits[9:8]);
    push_cmd.part       = acc_wbits[PART_W-1:0];
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================

  logic     [  IRQ_W-1:0] irq_set;
  logic     [FAULT_W-1:0] fault_set;
  logic                   push_refused;
  logic                   commit_write;
  lhs_cfg_t               cfg_d;
  logic     [       31:0] ctrl_merged;

  assign ctrl_merged = lane_merge(32'(cfg_q.enable), acc_wdata, acc_mask);

  assign push_refused = wr_hit && dec_hit && (acc_addr == ADDR_CMD_PUSH) && push_bad;
  assign commit_write = wr_ok && (acc_addr == ADDR_COMMIT) && acc_wbits[0];

  assign irq_set = {
    |unverified_i,
    events_i.record_written,
    trig_drop,
    push_refused,
    events_i.record_lost,
    events_i.unfundable,
    events_i.quiesce_timeout,
    events_i.bad_descriptor,
    events_i.session_fail,
    events_i.session_done
  };
  assign fault_set = {
    events_i.invalid_state, events_i.link_down, events_i.engine_reset, events_i.axi_error
  };

  always_comb begin
    cfg_d = cfg_q;
    if (wr_ok) begin
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        if (acc_word == WORD_CGROUP + 10'(g)) begin
          cfg_d.cgroup[g] = NUM_PART'(lane_merge(32'(cfg_q.cgroup[g]), acc_wdata, acc_mask));
        end
      end
      unique case (acc_addr)
        ADDR_CTRL: cfg_d.enable = ctrl_merged[0];
        ADDR_WAIT_BOUND:
        cfg_d.wait_bound = WAIT_BOUND_W'(lane_merge(32'(cfg_q.wait_bound), acc_wdata, acc_mask));
        ADDR_RING_BASE: begin
          cfg_d.ring_base = lane_merge(cfg_q.ring_base, acc_wdata, acc_mask) & 32'hFFFF_FFE0;
        end
        ADDR_RING_SIZE:
        cfg_d.ring_size = 16'(lane_merge(32'(cfg_q.ring_size), acc_wdata, acc_mask));
        ADDR_RING_TAIL:
        cfg_d.ring_tail = 16'(lane_merge(32'(cfg_q.ring_tail), acc_wdata, acc_mask));
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q            <= '0;
      cfg_q.wait_bound <= WAIT_RESET;
      cmd_addr_q       <= '0;
    end else begin
      cfg_q <= cfg_d;
      if (wr_ok && (acc_addr == ADDR_CMD_ADDR)) begin
        cmd_addr_q <= 26'(lane_merge({cmd_addr_q, 6'd0}, acc_wdata, acc_mask) >> 6);
      end
    end
  end

  // Unverified repairs, sticky per partition
  logic [NUM_PART-1:0] unverified_clear;

  assign unverified_clear = (wr_ok && (acc_addr == ADDR_UNVERIFIED)) ? acc_wbits[NUM_PART-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unverified_q <= '0;
    end else begin
      unverified_q <= (unverified_q & ~unverified_clear) | unverified_i;
    end
  end

  // Shadow tables and commit
  lhs_regs_tables u_tables (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_i            (wr_ok),
    .wr_word_i       (acc_word),
    .wr_data_i       (acc_wdata),
    .wr_mask_i       (acc_mask),
    .commit_write_i  (commit_write),
    .commit_apply_i  (commit_apply_i),
    .commit_pending_o(commit_pending),
    .rd_word_i       (acc_word),
    .shadow_read_o   (shadow_read),
    .force_read_o    (force_read),
    .shadow_o        (shadow_o),
    .tables_o        (tables_o)
  );

  // Interrupt and fault causes
  lhs_regs_irq u_irq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .irq_set_i        (irq_set),
    .fault_set_i      (fault_set),
    .irq_status_wr_i  (wr_ok && (acc_addr == ADDR_IRQ_STATUS)),
    .irq_enable_wr_i  (wr_ok && (acc_addr == ADDR_IRQ_ENABLE)),
    .fault_status_wr_i(wr_ok && (acc_addr == ADDR_FAULT_STATUS)),
    .fault_enable_wr_i(wr_ok && (acc_addr == ADDR_FAULT_ENABLE)),
    .wr_data_i        (acc_wdata),
    .wr_mask_i        (acc_mask),
    .irq_status_o     (irq_status),
    .irq_enable_o     (irq_enable),
    .fault_status_o   (fault_status),
    .fault_enable_o   (fault_enable),
    .irq_o            (irq_o),
    .fault_o          (fault_o)
  );

  // Periodic templates and periods
  lhs_regs_tmpl u_tmpl (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .wr_i                (wr_ok),
    .wr_word_i           (acc_word),
    .wr_data_i           (acc_wdata),
    .wr_mask_i           (acc_mask),
    .template_bad_o      (template_bad),
    .rd_part_i           (part_index),
    .template_cmd_read_o (template_cmd_read),
    .template_addr_read_o(template_addr_read),
    .period_read_o       (period_read),
    .template_cmd_o      (template_cmd),
    .period_o            (period),
    .period_wr_o         (period_wr)
  );

  // ===========================================================================
  // Responses and pulses
  // ===========================================================================

  logic              sw_abort_q;
  logic [PART_W-1:0] sw_abort_part_q;
  logic              sw_release_q;
  logic [PART_W-1:0] sw_release_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q          <= 1'b0;
      prdata_q          <= '0;
      pslverr_q         <= 1'b0;
      tap_pend_q        <= 1'b0;
      tap_write_q       <= 1'b0;
      tap_addr_q        <= '0;
      tap_wdata_q       <= '0;
      tap_done_q        <= 1'b0;
      tap_rdata_q       <= '0;
      tap_err_q         <= 1'b0;
      sw_abort_q        <= 1'b0;
      sw_abort_part_q   <= '0;
      sw_release_q      <= 1'b0;
      sw_release_part_q <= '0;
    end else begin
      pready_q <= apb_exec;
      if (apb_exec) begin
        pslverr_q <= tap_lock_i || acc_err;
        prdata_q  <= (tap_lock_i || acc_err || pwrite_i) ? '0 : rd_value;
      end

      if (tap_req_i) begin
        tap_write_q <= tap_write_i;
        tap_addr_q  <= tap_addr_i;
        tap_wdata_q <= tap_wdata_i;
      end
      tap_pend_q <= (tap_pend_q && !tap_exec) || tap_req_i;
      tap_done_q <= tap_exec;
      if (tap_exec) begin
        tap_rdata_q <= (acc_err || tap_write_q) ? '0 : rd_value;
        tap_err_q   <= acc_err;
      end

      sw_abort_q   <= wr_ok && (acc_addr == ADDR_ABORT);
      sw_release_q <= wr_ok && (acc_addr == ADDR_RELEASE);
      if (wr_ok && (acc_addr == ADDR_ABORT)) begin
        sw_abort_part_q <= acc_wbits[PART_W-1:0];
      end
      if (wr_ok && (acc_addr == ADDR_RELEASE)) begin
        sw_release_part_q <= acc_wbits[PART_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign pready_o          = pready_q;
  assign prdata_o          = prdata_q;
  assign pslverr_o         = pslverr_q;
  assign tap_rdata_o       = tap_rdata_q;
  assign tap_err_o         = tap_err_q;
  assign tap_done_o        = tap_done_q;
  assign cfg_o             = cfg_q;
  assign commit_pending_o  = commit_pending;
  assign sw_abort_o        = sw_abort_q;
  assign sw_abort_part_o   = sw_abort_part_q;
  assign sw_release_o      = sw_release_q;
  assign sw_release_part_o = sw_release_part_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_apb_setup_first, !(psel_i && penable_i) || $past(psel_i), clk_i, rst_ni)
  `LHS_ASSERT(a_apb_stable, !(psel_i && penable_i && !pready_q) || ($stable(paddr_i) && $stable
              (pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i)), clk_i, rst_ni)
  `LHS_ASSERT(a_apb_slot, !apb_exec || apb_slot_q, clk_i, rst_ni)
  `LHS_ASSERT(a_apb_exec, apb_exec == (psel_i && penable_i && !pready_q), clk_i, rst_ni)
  `LHS_ASSERT(a_staged_addr,
              !apb_exec || ({apb_addr_q, apb_write_q} == {paddr_i[APB_ADDR_W-1:2], pwrite_i}),
              clk_i, rst_ni)
  `LHS_ASSERT(a_decode_match,
              !(apb_exec || tap_exec) || ({dec_hit, dec_writable} == {rd_hit, rd_writable}), clk_i,
              rst_ni)
  `LHS_ASSERT(a_tap_one_request, !(tap_req_i && tap_pend_q), clk_i, rst_ni)
  `LHS_ASSERT(a_pready_pulse, !pready_q || !$past(pready_q), clk_i, rst_ni)
  `LHS_ASSERT(a_one_access, !(tap_exec && apb_exec), clk_i, rst_ni)
  `LHS_COVER(c_tap_waits, tap_pend_q && apb_exec, clk_i, rst_ni)
  `LHS_ASSERT(a_unverified_sticky, ($past(unverified_i) & ~unverified_q) == '0, clk_i, rst_ni)
  `LHS_COVER(c_unverified_set_clear, |(unverified_i & unverified_clear), clk_i, rst_ni)
  `LHS_ASSERT(a_sw_abort_part, !sw_abort_q || (sw_abort_part_q < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_sw_release_part, !sw_release_q || (sw_release_part_q < PART_W'(NUM_PART)), clk_i,
              rst_ni)

  // Unused inputs and bits
  logic unused_bits;
  assign unused_bits = ^{pprot_i, paddr_i[1:0], tap_addr_q[1:0], acc_wbits[31:21], acc_wbits[15:14],
                         acc_wbits[11:10], acc_wbits[7:5], ctrl_merged[31:1]};

endmodule

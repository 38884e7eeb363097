// =============================================================================
// lhs_regs.sv
// APB4 register file, command queue and interrupts
// =============================================================================

`include "lhs_assert.svh"

module lhs_regs
  import lhs_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // APB4 slave
  input  logic [APB_ADDR_W-1:0]                    paddr_i,
  input  logic                                     psel_i,
  input  logic                                     penable_i,
  input  logic                                     pwrite_i,
  input  logic [2:0]                               pprot_i,
  input  logic [APB_DATA_W-1:0]                    pwdata_i,
  input  logic [APB_DATA_W/8-1:0]                  pstrb_i,
  output logic                                     pready_o,
  output logic [APB_DATA_W-1:0]                    prdata_o,
  output logic                                     pslverr_o,

  // Register access from the TAP
  input  logic                                     tap_req_i,
  input  logic                                     tap_write_i,
  input  logic [APB_ADDR_W-1:0]                    tap_addr_i,
  input  logic [31:0]                              tap_wdata_i,
  output logic [31:0]                              tap_rdata_o,
  output logic                                     tap_err_o,
  output logic                                     tap_done_o,
  input  logic                                     tap_lock_i,

  // Configuration and tables
  output lhs_cfg_t                                 cfg_o,
  output lhs_tables_t                              tables_o,
  output lhs_tables_t                              shadow_o,
  output logic                                     commit_pending_o,
  input  logic                                     commit_apply_i,

  // Command queue
  output logic [QUEUE_DEPTH-1:0]                   q_valid_o,
  output lhs_cmd_t [QUEUE_DEPTH-1:0]               q_cmd_o,
  output logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]  q_older_o,
  output logic [QUEUE_DEPTH-1:0]                   q_alloc_o,
  input  logic                                     q_remove_i,
  input  logic [QUEUE_IDX_W-1:0]                   q_remove_idx_i,
  input  logic [QUEUE_DEPTH-1:0]                   q_inflight_i,

  // Software abort and release
  output logic                                     sw_abort_o,
  output logic [PART_W-1:0]                        sw_abort_part_o,
  output logic                                     sw_release_o,
  output logic [PART_W-1:0]                        sw_release_part_o,

  // Status inputs
  input  lhs_part_status_t [NUM_PART-1:0]          part_status_i,
  input  lhs_pwr_status_t                          pwr_status_i,
  input  logic [NUM_PART-1:0][COST_W-1:0]          part_tokens_i,
  input  logic [15:0]                              ring_head_i,
  input  lhs_events_t                              events_i,

  // Interrupt and fault
  output logic                                     irq_o,
  output logic                                     fault_o
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID           = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION      = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL         = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS       = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS   = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE   = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_ADDR     = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_PUSH     = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_CANCEL   = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_STATUS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ABORT        = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RELEASE      = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_HELD         = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE       = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUDGET       = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_HELD_TOTAL   = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT       = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAIT_BOUND   = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RAMP_STEP    = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUDGET_CAP   = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIG_MERGED  = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIG_DROPPED = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_BUDGET = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_BASE_COST    = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE_FACTOR  = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CGROUP       = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE    = 12'h120;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE    = 12'h124;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_HEAD    = 12'h128;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_TAIL    = 12'h12C;

  // Shadow tables at 0x050..0x0EF, in-force views at the same offsets + 0x600
  localparam logic [APB_ADDR_W-1:0] ADDR_FORCE_OFFSET = 12'h600;

  // Word addresses
  localparam logic [9:0] WORD_RAMP_STEP    = ADDR_RAMP_STEP[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_BUDGET_CAP   = ADDR_BUDGET_CAP[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_LEVEL_BUDGET = ADDR_LEVEL_BUDGET[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_BASE_COST    = ADDR_BASE_COST[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_MODE_FACTOR  = ADDR_MODE_FACTOR[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_CGROUP       = ADDR_CGROUP[APB_ADDR_W-1:2];

  // Word-address blocks of 32 words holding one register per partition
  localparam logic [4:0] BLOCK_BASE_COST     = 5'h01;
  localparam logic [4:0] BLOCK_TEMPLATE_CMD  = 5'h04;
  localparam logic [4:0] BLOCK_TEMPLATE_ADDR = 5'h05;
  localparam logic [4:0] BLOCK_PART_STATUS   = 5'h06;
  localparam logic [4:0] BLOCK_PART_TOKENS   = 5'h07;
  localparam logic [4:0] BLOCK_PERIOD        = 5'h08;

  localparam logic [31:0] ID_VALUE      = 32'h4C48_5342;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam logic [BASE_W-1:0]   BASE_RESET       = 10'd64;
  localparam logic [BUDGET_W-1:0] BUDGET_RESET     = 10'd1023;
  localparam logic [WAIT_BOUND_W-1:0] WAIT_RESET   = 24'h10_0000;
  localparam logic [DIV_W-1:0]    TEMPLATE_DIV_RESET = 5'd16;
  localparam logic [3:0]          FAULT_EN_RESET   = 4'hF;

  localparam int unsigned IRQ_W   = 8;
  localparam int unsigned FAULT_W = 4;

  function automatic lhs_tables_t tables_reset();
    lhs_tables_t t;
    for (int p = 0; p < NUM_PART; p++) begin
      t.base[p] = BASE_RESET;
    end
    t.factor[TOGGLE_PLAIN] = 4'd8;
    t.factor[TOGGLE_HALF]  = 4'd4;
    t.factor[TOGGLE_QUART] = 4'd2;
    t.factor[TOGGLE_EIGHT] = 4'd1;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      t.level_budget[l] = BUDGET_RESET;
    end
    t.cap       = BUDGET_RESET;
    t.ramp_step = BUDGET_RESET;
    return t;
  endfunction

  // Byte-lane merge for writable fields
  function automatic logic [31:0] lane_merge(input logic [31:0] old_value,
                                             input logic [31:0] new_value,
                                             input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Reads one shadow-table register at offsets 0x050..0x0EF
  function automatic logic [32:0] table_read(input lhs_tables_t t, input logic [9:0] word);
    logic [32:0] result;
    result = '0;
    if (word == WORD_RAMP_STEP) begin
      result = {1'b1, 22'd0, t.ramp_step};
    end else if (word == WORD_BUDGET_CAP) begin
      result = {1'b1, 22'd0, t.cap};
    end else if (word[9:3] == WORD_LEVEL_BUDGET[9:3]) begin
      result = {1'b1, 22'd0, t.level_budget[word[2:0]]};
    end else if ((word[9:5] == BLOCK_BASE_COST) && (word[4:0] < 5'(NUM_PART))) begin
      for (int p = 0; p < NUM_PART; p++) begin
        if (word[4:0] == 5'(p)) begin
          result = {1'b1, 22'd0, t.base[p]};
        end
      end
    end else if (word[9:2] == WORD_MODE_FACTOR[9:2]) begin
      result = {1'b1, 28'd0, t.factor[word[1:0]]};
    end
    return result;
  endfunction

  // Whether a word address holds one of the registers that table_read reads
  function automatic logic table_hit(input logic [9:0] word);
    return (word == WORD_RAMP_STEP) || (word == WORD_BUDGET_CAP)
           || (word[9:3] == WORD_LEVEL_BUDGET[9:3])
           || ((word[9:5] == BLOCK_BASE_COST) && (word[4:0] < 5'(NUM_PART)))
           || (word[9:2] == WORD_MODE_FACTOR[9:2]);
  endfunction

  // Hit and writable flags of an address, as the read decode gives them
  function automatic logic [1:0] map_flags(input logic [APB_ADDR_W-1:0] addr);
    logic [1:0] flags;
    logic [9:0] word;
    logic       part_ok;
    word    = addr[APB_ADDR_W-1:2];
    part_ok = word[4:0] < 5'(NUM_PART);
    flags   = 2'b00;
    unique case (addr)
      ADDR_ID, ADDR_VERSION, ADDR_STATUS, ADDR_QUEUE_STATUS, ADDR_HELD, ADDR_ACTIVE,
      ADDR_BUDGET, ADDR_HELD_TOTAL, ADDR_TRIG_MERGED, ADDR_TRIG_DROPPED,
      ADDR_RING_HEAD: flags = 2'b10;
      ADDR_CTRL, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_FAULT_STATUS, ADDR_FAULT_ENABLE,
      ADDR_CMD_ADDR, ADDR_CMD_PUSH, ADDR_CMD_CANCEL, ADDR_ABORT, ADDR_RELEASE, ADDR_COMMIT,
      ADDR_WAIT_BOUND, ADDR_RING_BASE, ADDR_RING_SIZE, ADDR_RING_TAIL: flags = 2'b11;
      default: begin
        if (table_hit(word)) begin
          flags = 2'b11;
        end else if (table_hit(10'(word - 10'(ADDR_FORCE_OFFSET >> 2)))) begin
          flags = 2'b10;
        end else if (word[9:3] == WORD_CGROUP[9:3]) begin
          flags = 2'b11;
        end else if (((word[9:5] == BLOCK_TEMPLATE_CMD) || (word[9:5] == BLOCK_TEMPLATE_ADDR)
                      || (word[9:5] == BLOCK_PERIOD)) && part_ok) begin
          flags = 2'b11;
        end else if (((word[9:5] == BLOCK_PART_STATUS) || (word[9:5] == BLOCK_PART_TOKENS))
                     && part_ok) begin
          flags = 2'b10;
        end
      end
    endcase
    return flags;
  endfunction

  // ===========================================================================
  // Access port shared by APB and the TAP
  // ===========================================================================

  logic                  pready_q;
  logic [31:0]           prdata_q;
  logic                  pslverr_q;
  logic                  apb_exec;

  logic                  tap_pend_q;
  logic                  tap_write_q;
  logic [APB_ADDR_W-1:0] tap_addr_q;
  logic [31:0]           tap_wdata_q;
  logic                  tap_exec;
  logic                  tap_done_q;
  logic [31:0]           tap_rdata_q;
  logic                  tap_err_q;

  logic                  apb_setup;
  logic                  apb_slot_q;
  logic [APB_ADDR_W-1:2] apb_addr_q;
  logic                  apb_write_q;
  logic [31:0]           apb_wdata_q;
  logic [APB_DATA_W/8-1:0] apb_strb_q;

  logic                  acc_valid;
  logic                  acc_write;
  logic [APB_ADDR_W-1:0] acc_addr;
  logic [APB_ADDR_W-1:0] dec_addr;
  logic [31:0]           acc_wdata;
  logic [31:0]           acc_mask;
  logic [31:0]           acc_wbits;
  logic [9:0]            acc_word;
  logic [9:0]            dec_word;

  // Every APB transfer takes one wait state and executes in its first access
  // cycle. A TAP request waits for a cycle in which no APB transfer executes.
  assign apb_exec = psel_i && penable_i && !pready_q;
  assign tap_exec = tap_pend_q && !apb_exec && !apb_slot_q;

  // The setup cycle stages the address, write flag, data and strobes, which
  // stay stable up to the execution edge. The staging flops have no reset, so
  // a setup cycle held in reset is still captured (REG-2). apb_slot_q marks
  // the cycle after a setup cycle, which is the first access cycle, and the
  // first cycle after reset, where a held transfer executes.
  assign apb_setup = psel_i && !penable_i;

  always_ff @(posedge clk_i) begin
    if (apb_setup) begin
      apb_addr_q  <= paddr_i[APB_ADDR_W-1:2];
      apb_write_q <= pwrite_i;
      apb_wdata_q <= pwdata_i;
      apb_strb_q  <= pstrb_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_slot_q <= 1'b1;
    end else begin
      apb_slot_q <= apb_setup;
    end
  end

  // Only the execute enable comes from the APB inputs in the same cycle. The
  // read data takes the live address; decode, checks and writes take the
  // staged one.
  assign acc_valid = (apb_exec && !tap_lock_i) || tap_exec;
  assign acc_write = apb_slot_q ? apb_write_q : tap_write_q;
  // Byte address bits 1:0 are ignored
  assign acc_addr  = {apb_exec ? paddr_i[APB_ADDR_W-1:2] : tap_addr_q[APB_ADDR_W-1:2], 2'b00};
  assign dec_addr  = {apb_slot_q ? apb_addr_q : tap_addr_q[APB_ADDR_W-1:2], 2'b00};
  assign acc_wdata = apb_slot_q ? apb_wdata_q : tap_wdata_q;
  assign acc_word  = acc_addr[APB_ADDR_W-1:2];
  assign dec_word  = dec_addr[APB_ADDR_W-1:2];

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      acc_mask[8*b +: 8] = (apb_slot_q ? apb_strb_q[b] : 1'b1) ? 8'hFF : 8'h00;
    end
  end

  assign acc_wbits = acc_wdata & acc_mask;

  // ===========================================================================
  // Register state
  // ===========================================================================

  lhs_cfg_t                         cfg_q;
  lhs_tables_t                      shadow_q;
  lhs_tables_t                      force_q;
  logic                             commit_pending_q;
  logic [IRQ_W-1:0]                 irq_status_q;
  logic [IRQ_W-1:0]                 irq_enable_q;
  logic [FAULT_W-1:0]               fault_status_q;
  logic [FAULT_W-1:0]               fault_enable_q;
  logic [AXI_ADDR_W-1:6]            cmd_addr_q;
  logic [NUM_PART-1:0][1:0]         tmpl_mode_q;
  logic [NUM_PART-1:0][DIV_W-1:0]   tmpl_div_q;
  logic [NUM_PART-1:0][31:6]        tmpl_addr_q;
  logic [NUM_PART-1:0][31:0]        period_q;
  logic                             irq_q;
  logic                             fault_q;

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic                       push;
  lhs_cmd_t                   push_cmd;
  logic                       cancel;
  logic                       cancel_conflict;
  logic                       queue_full;
  logic [QUEUE_IDX_W:0]       queue_count;
  logic [NUM_PART-1:0]        period_wr;
  lhs_cmd_t [NUM_PART-1:0]    template_cmd;
  logic [15:0]                trig_merged;
  logic [15:0]                trig_dropped;
  logic                       trig_drop;

  for (genvar p = 0; p < NUM_PART; p++) begin : g_template
    assign template_cmd[p].desc_addr  = {tmpl_addr_q[p], 6'd0};
    assign template_cmd[p].target_div = tmpl_div_q[p];
    assign template_cmd[p].mode       = toggle_mode_e'(tmpl_mode_q[p]);
    assign template_cmd[p].part       = PART_W'(p);
  end

  lhs_cmd_queue u_cmd_queue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .push_i            (push),
    .push_cmd_i        (push_cmd),
    .cancel_i          (cancel),
    .cancel_part_i     (acc_wbits[PART_W-1:0]),
    .cancel_conflict_o (cancel_conflict),
    .full_o            (queue_full),
    .count_o           (queue_count),
    .period_i          (period_q),
    .period_wr_i       (period_wr),
    .template_i        (template_cmd),
    .merged_o          (trig_merged),
    .dropped_o         (trig_dropped),
    .drop_o            (trig_drop),
    .q_valid_o         (q_valid_o),
    .q_cmd_o           (q_cmd_o),
    .q_older_o         (q_older_o),
    .q_alloc_o         (q_alloc_o),
    .q_remove_i        (q_remove_i),
    .q_remove_idx_i    (q_remove_idx_i),
    .q_inflight_i      (q_inflight_i)
  );

  // ===========================================================================
  // Read decode
  // ===========================================================================

  logic        rd_hit;
  logic        rd_writable;
  logic [31:0] rd_value;
  logic [32:0] shadow_read;
  logic [32:0] force_read;
  logic [NUM_PART-1:0] held_mask;
  logic [NUM_PART-1:0] active_mask;
  logic [4:0]  part_index;
  logic        part_index_ok;
  logic [4:0]  dec_part;
  logic        dec_hit;
  logic        dec_writable;

  assign part_index    = acc_word[4:0];
  assign part_index_ok = part_index < 5'(NUM_PART);
  assign dec_part      = dec_word[4:0];
  assign {dec_hit, dec_writable} = map_flags(dec_addr);

  // Per-partition read selects, written out so no index passes entry 23
  logic [31:0] template_cmd_read;
  logic [31:0] template_addr_read;
  logic [31:0] period_read;
  logic [31:0] part_status_read;
  logic [31:0] part_tokens_read;

  always_comb begin
    template_cmd_read  = '0;
    template_addr_read = '0;
    period_read        = '0;
    part_status_read   = '0;
    part_tokens_read   = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (part_index == 5'(p)) begin
        template_cmd_read  = {11'd0, tmpl_div_q[p], 6'd0, tmpl_mode_q[p], 8'd0};
        template_addr_read = {tmpl_addr_q[p], 6'd0};
        period_read        = period_q[p];
        part_status_read   = 32'(part_status_i[p]);
        part_tokens_read   = 32'(part_tokens_i[p]);
      end
    end
  end

  // The same selects at the staged address, for the byte-lane merges
  logic [31:0] dec_template_cmd;
  logic [31:0] dec_template_addr;
  logic [31:0] dec_period;

  always_comb begin
    dec_template_cmd  = '0;
    dec_template_addr = '0;
    dec_period        = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (dec_part == 5'(p)) begin
        dec_template_cmd  = {11'd0, tmpl_div_q[p], 6'd0, tmpl_mode_q[p], 8'd0};
        dec_template_addr = {tmpl_addr_q[p], 6'd0};
        dec_period        = period_q[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      held_mask[p]   = part_status_i[p].held;
      active_mask[p] = part_status_i[p].row != ROW_IDLE;
    end
  end

  assign shadow_read = table_read(shadow_q, acc_word);
  assign force_read  = table_read(force_q, 10'(acc_word - 10'(ADDR_FORCE_OFFSET >> 2)));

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
      ADDR_CTRL:         rd_value = {31'd0, cfg_q.enable};
      ADDR_STATUS: begin
        rd_value    = {19'd0, queue_count, cfg_q.enable, queue_count == '0, queue_full,
                       tap_lock_i, pwr_status_i.grants_stopped, pwr_status_i.reserve_active,
                       pwr_status_i.cut_active, commit_pending_q};
        rd_writable = 1'b0;
      end
      ADDR_IRQ_STATUS:   rd_value = {24'd0, irq_status_q};
      ADDR_IRQ_ENABLE:   rd_value = {24'd0, irq_enable_q};
      ADDR_FAULT_STATUS: rd_value = {28'd0, fault_status_q};
      ADDR_FAULT_ENABLE: rd_value = {28'd0, fault_enable_q};
      ADDR_CMD_ADDR:     rd_value = {cmd_addr_q, 6'd0};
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
        rd_value    = {1'b0, pwr_status_i.level, 2'd0, pwr_status_i.budget_acked, 6'd0,
                       pwr_status_i.budget_in_force};
        rd_writable = 1'b0;
      end
      ADDR_HELD_TOTAL: begin
        rd_value    = {14'd0, pwr_status_i.held_total};
        rd_writable = 1'b0;
      end
      ADDR_COMMIT:       rd_value = {31'd0, commit_pending_q};
      ADDR_WAIT_BOUND:   rd_value = {8'd0, cfg_q.wait_bound};
      ADDR_TRIG_MERGED: begin
        rd_value    = {16'd0, trig_merged};
        rd_writable = 1'b0;
      end
      ADDR_TRIG_DROPPED: begin
        rd_value    = {16'd0, trig_dropped};
        rd_writable = 1'b0;
      end
      ADDR_RING_BASE:    rd_value = {cfg_q.ring_base[31:5], 5'd0};
      ADDR_RING_SIZE:    rd_value = {16'd0, cfg_q.ring_size};
      ADDR_RING_HEAD: begin
        rd_value    = {16'd0, ring_head_i};
        rd_writable = 1'b0;
      end
      ADDR_RING_TAIL:    rd_value = {16'd0, cfg_q.ring_tail};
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
  logic [DIV_W-1:0] template_div;
  logic [31:0]      template_merged;
  logic [31:0]      template_addr_merged;
  logic             wr_hit;
  logic             acc_err;
  logic             wr_err;
  logic             wr_ok;

  assign push_div        = acc_wbits[20:16];
  assign part_bad        = acc_wbits[PART_W-1:0] >= PART_W'(NUM_PART);
  assign push_bad        = queue_full || part_bad || (push_div < DIV_W'(DIV_MIN))
                           || (push_div > DIV_W'(DIV_MAX));
  assign cancel_bad      = part_bad || cancel_conflict;
  assign template_merged = lane_merge(dec_template_cmd, acc_wdata, acc_mask);
  assign template_addr_merged = lane_merge(dec_template_addr, acc_wdata, acc_mask);
  assign template_div    = template_merged[20:16];
  assign template_bad    = (template_div < DIV_W'(DIV_MIN)) || (template_div > DIV_W'(DIV_MAX));

  always_comb begin
    acc_err = !rd_hit || (acc_write && !rd_writable);
    if (acc_write && rd_hit) begin
      unique case (acc_addr)
        ADDR_CMD_PUSH:          acc_err = push_bad;
        ADDR_CMD_CANCEL:        acc_err = cancel_bad;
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
      unique case (dec_addr)
        ADDR_CMD_PUSH:          wr_err = push_bad;
        ADDR_CMD_CANCEL:        wr_err = cancel_bad;
        ADDR_ABORT, ADDR_RELEASE: wr_err = part_bad;
        default: begin
          if (dec_word[9:5] == BLOCK_TEMPLATE_CMD) begin
            wr_err = template_bad;
          end
        end
      endcase
    end
  end

  assign wr_hit = acc_valid && acc_write;
  assign wr_ok  = wr_hit && !wr_err;

  assign push     = wr_ok && (dec_addr == ADDR_CMD_PUSH);
  assign cancel   = wr_ok && (dec_addr == ADDR_CMD_CANCEL);

  always_comb begin
    push_cmd.desc_addr  = {cmd_addr_q, 6'd0};
    push_cmd.target_div = push_div;
    push_cmd.mode       = toggle_mode_e'(acc_wbits[9:8]);
    push_cmd.part       = acc_wbits[PART_W-1:0];
  end

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      period_wr[p] = wr_ok && (dec_word[9:5] == BLOCK_PERIOD) && (dec_part == 5'(p));
    end
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================

  logic [IRQ_W-1:0]   irq_set;
  logic [FAULT_W-1:0] fault_set;
  logic [IRQ_W-1:0]   irq_clear;
  logic [FAULT_W-1:0] fault_clear;
  logic               push_refused;
  logic               commit_write;
  lhs_tables_t        shadow_d;
  lhs_cfg_t           cfg_d;
  logic [31:0]        ctrl_merged;

  assign ctrl_merged = lane_merge(32'(cfg_q.enable), acc_wdata, acc_mask);

  assign push_refused = wr_hit && dec_hit && (dec_addr == ADDR_CMD_PUSH) && push_bad;
  assign commit_write = wr_ok && (dec_addr == ADDR_COMMIT) && acc_wbits[0];

  assign irq_set = {trig_drop, push_refused, events_i.record_lost, events_i.unfundable,
                    events_i.quiesce_timeout, events_i.bad_descriptor, events_i.session_fail,
                    events_i.session_done};
  assign fault_set = {events_i.invalid_state, events_i.link_down, events_i.engine_reset,
                      events_i.axi_error};

  assign irq_clear   = (wr_ok && (dec_addr == ADDR_IRQ_STATUS)) ? acc_wbits[IRQ_W-1:0] : '0;
  assign fault_clear = (wr_ok && (dec_addr == ADDR_FAULT_STATUS)) ? acc_wbits[FAULT_W-1:0] : '0;

  always_comb begin
    shadow_d = shadow_q;
    cfg_d    = cfg_q;
    if (wr_ok) begin
      if (dec_word == WORD_RAMP_STEP) begin
        shadow_d.ramp_step = BUDGET_W'(lane_merge(32'(shadow_q.ramp_step), acc_wdata, acc_mask));
      end
      if (dec_word == WORD_BUDGET_CAP) begin
        shadow_d.cap = BUDGET_W'(lane_merge(32'(shadow_q.cap), acc_wdata, acc_mask));
      end
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (dec_word == WORD_LEVEL_BUDGET + 10'(l)) begin
          shadow_d.level_budget[l] = BUDGET_W'(lane_merge(32'(shadow_q.level_budget[l]),
                                                          acc_wdata, acc_mask));
        end
      end
      for (int p = 0; p < NUM_PART; p++) begin
        if (dec_word == WORD_BASE_COST + 10'(p)) begin
          shadow_d.base[p] = BASE_W'(lane_merge(32'(shadow_q.base[p]), acc_wdata, acc_mask));
        end
      end
      for (int m = 0; m < NUM_MODES; m++) begin
        if (dec_word == WORD_MODE_FACTOR + 10'(m)) begin
          shadow_d.factor[m] = FACTOR_W'(lane_merge(32'(shadow_q.factor[m]), acc_wdata, acc_mask));
        end
      end
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        if (dec_word == WORD_CGROUP + 10'(g)) begin
          cfg_d.cgroup[g] = NUM_PART'(lane_merge(32'(cfg_q.cgroup[g]), acc_wdata, acc_mask));
        end
      end
      unique case (dec_addr)
        ADDR_CTRL:       cfg_d.enable     = ctrl_merged[0];
        ADDR_WAIT_BOUND: cfg_d.wait_bound = WAIT_BOUND_W'(lane_merge(32'(cfg_q.wait_bound), acc_wdata,
                                                                     acc_mask));
        ADDR_RING_BASE: begin
          cfg_d.ring_base = lane_merge(cfg_q.ring_base, acc_wdata, acc_mask) & 32'hFFFF_FFE0;
        end
        ADDR_RING_SIZE:  cfg_d.ring_size  = 16'(lane_merge(32'(cfg_q.ring_size), acc_wdata, acc_mask));
        ADDR_RING_TAIL:  cfg_d.ring_tail  = 16'(lane_merge(32'(cfg_q.ring_tail), acc_wdata, acc_mask));
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q            <= '0;
      cfg_q.wait_bound <= WAIT_RESET;
      shadow_q         <= tables_reset();
      force_q          <= tables_reset();
      commit_pending_q <= 1'b0;
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      fault_status_q   <= '0;
      fault_enable_q   <= FAULT_EN_RESET;
      cmd_addr_q       <= '0;
      irq_q            <= 1'b0;
      fault_q          <= 1'b0;
    end else begin
      cfg_q    <= cfg_d;
      shadow_q <= shadow_d;

      // The applying edge copies the shadow as it stood before that edge
      if (commit_apply_i) begin
        force_q <= shadow_q;
      end
      commit_pending_q <= (commit_pending_q && !commit_apply_i) || commit_write;

      // Sticky status, where a set wins over a clear in the same cycle
      irq_status_q   <= (irq_status_q & ~irq_clear) | irq_set;
      fault_status_q <= (fault_status_q & ~fault_clear) | fault_set;

      if (wr_ok && (dec_addr == ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= IRQ_W'(lane_merge(32'(irq_enable_q), acc_wdata, acc_mask));
      end
      if (wr_ok && (dec_addr == ADDR_FAULT_ENABLE)) begin
        fault_enable_q <= FAULT_W'(lane_merge(32'(fault_enable_q), acc_wdata, acc_mask));
      end
      if (wr_ok && (dec_addr == ADDR_CMD_ADDR)) begin
        cmd_addr_q <= 26'(lane_merge({cmd_addr_q, 6'd0}, acc_wdata, acc_mask) >> 6);
      end

      irq_q   <= |(irq_status_q & irq_enable_q);
      fault_q <= |(fault_status_q & fault_enable_q);
    end
  end

  // Periodic templates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmpl_mode_q <= '0;
      tmpl_div_q  <= {NUM_PART{TEMPLATE_DIV_RESET}};
      tmpl_addr_q <= '0;
      period_q    <= '0;
    end else if (wr_ok) begin
      for (int p = 0; p < NUM_PART; p++) begin
        if (dec_part == 5'(p)) begin
          if (dec_word[9:5] == BLOCK_TEMPLATE_CMD) begin
            tmpl_mode_q[p] <= template_merged[9:8];
            tmpl_div_q[p]  <= template_div;
          end
          if (dec_word[9:5] == BLOCK_TEMPLATE_ADDR) begin
            tmpl_addr_q[p] <= template_addr_merged[31:6];
          end
          if (dec_word[9:5] == BLOCK_PERIOD) begin
            period_q[p] <= lane_merge(dec_period, acc_wdata, acc_mask);
          end
        end
      end
    end
  end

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

      sw_abort_q   <= wr_ok && (dec_addr == ADDR_ABORT);
      sw_release_q <= wr_ok && (dec_addr == ADDR_RELEASE);
      if (wr_ok && (dec_addr == ADDR_ABORT)) begin
        sw_abort_part_q <= acc_wbits[PART_W-1:0];
      end
      if (wr_ok && (dec_addr == ADDR_RELEASE)) begin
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
  assign tables_o          = force_q;
  assign shadow_o          = shadow_q;
  assign commit_pending_o  = commit_pending_q;
  assign sw_abort_o        = sw_abort_q;
  assign sw_abort_part_o   = sw_abort_part_q;
  assign sw_release_o      = sw_release_q;
  assign sw_release_part_o = sw_release_part_q;
  assign irq_o             = irq_q;
  assign fault_o           = fault_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_apb_setup_first, !(psel_i && penable_i) || $past(psel_i), clk_i, rst_ni)
  `LHS_ASSERT(a_apb_stable, !(psel_i && penable_i && !pready_q)
              || ($stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i)),
              clk_i, rst_ni)
  `LHS_ASSERT(a_apb_slot, !apb_exec || apb_slot_q, clk_i, rst_ni)
  `LHS_ASSERT(a_staged_addr, !(apb_exec || tap_exec) || (dec_addr == acc_addr), clk_i, rst_ni)
  `LHS_ASSERT(a_decode_match, !(apb_exec || tap_exec)
              || ({dec_hit, dec_writable} == {rd_hit, rd_writable}), clk_i, rst_ni)
  `LHS_ASSERT(a_tap_one_request, !(tap_req_i && tap_pend_q), clk_i, rst_ni)
  `LHS_ASSERT(a_commit_when_pending, !commit_apply_i || commit_pending_q, clk_i, rst_ni)
  `LHS_ASSERT(a_pready_pulse, !pready_q || !$past(pready_q), clk_i, rst_ni)
  `LHS_ASSERT(a_one_access, !(tap_exec && apb_exec), clk_i, rst_ni)
  `LHS_COVER(c_set_and_clear, |(irq_set & irq_clear), clk_i, rst_ni)
  `LHS_COVER(c_commit_and_write, commit_apply_i && wr_ok, clk_i, rst_ni)
  `LHS_COVER(c_tap_waits, tap_pend_q && apb_exec, clk_i, rst_ni)
  `LHS_ASSERT(a_sw_abort_part, !sw_abort_q || (sw_abort_part_q < PART_W'(NUM_PART)), clk_i, rst_ni)
  `LHS_ASSERT(a_sw_release_part, !sw_release_q || (sw_release_part_q < PART_W'(NUM_PART)), clk_i,
              rst_ni)

  // Unused inputs and bits
  logic unused_bits;
  assign unused_bits = ^{pprot_i, paddr_i[1:0], tap_addr_q[1:0], acc_wbits[31:21], acc_wbits[15:10], template_merged[31:21],
                         template_merged[15:10], template_merged[7:0], ctrl_merged[31:1],
                         template_addr_merged[5:0]};

endmodule

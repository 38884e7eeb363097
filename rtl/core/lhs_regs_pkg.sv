// =============================================================================
// lhs_regs_pkg.sv
// Register map, reset values and decode functions
// =============================================================================

package lhs_regs_pkg;

  import lhs_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_ADDR = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_PUSH = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_CANCEL = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_STATUS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ABORT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RELEASE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_HELD = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUDGET = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_HELD_TOTAL = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAIT_BOUND = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RAMP_STEP = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUDGET_CAP = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIG_MERGED = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIG_DROPPED = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_BUDGET = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_BASE_COST = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE_FACTOR = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CGROUP = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE = 12'h120;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE = 12'h124;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_HEAD = 12'h128;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_TAIL = 12'h12C;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNVERIFIED = 12'h130;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_BASE_COST = 12'h140;

  // Shadow tables at 0x050..0x0FF and 0x140..0x19F, in-force views at the same
  // offsets + 0x600
  localparam logic [APB_ADDR_W-1:0] ADDR_FORCE_OFFSET = 12'h600;

  // Word addresses
  localparam logic [9:0] WORD_RAMP_STEP = ADDR_RAMP_STEP[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_BUDGET_CAP = ADDR_BUDGET_CAP[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_LEVEL_BUDGET = ADDR_LEVEL_BUDGET[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_BASE_COST = ADDR_BASE_COST[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_MODE_FACTOR = ADDR_MODE_FACTOR[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_MEM_BASE_COST = ADDR_MEM_BASE_COST[APB_ADDR_W-1:2];
  localparam logic [9:0] WORD_CGROUP = ADDR_CGROUP[APB_ADDR_W-1:2];

  // Word-address blocks of 32 words holding one register per partition
  localparam logic [4:0] BLOCK_BASE_COST = 5'h01;
  localparam logic [4:0] BLOCK_TEMPLATE_CMD = 5'h04;
  localparam logic [4:0] BLOCK_TEMPLATE_ADDR = 5'h05;
  localparam logic [4:0] BLOCK_PART_STATUS = 5'h06;
  localparam logic [4:0] BLOCK_PART_TOKENS = 5'h07;
  localparam logic [4:0] BLOCK_PERIOD = 5'h08;

  localparam logic [31:0] ID_VALUE = 32'h4C48_5342;
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd2;
  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam logic [BASE_W-1:0] BASE_RESET = 10'd64;
  localparam logic [BASE_W-1:0] MEM_BASE_RESET = 10'd64;
  localparam logic [BUDGET_W-1:0] BUDGET_RESET = 10'd1023;
  localparam logic [WAIT_BOUND_W-1:0] WAIT_RESET = 24'h10_0000;
  localparam logic [DIV_W-1:0] TEMPLATE_DIV_RESET = 5'd16;
  localparam logic [3:0] FAULT_EN_RESET = 4'hF;

  localparam int unsigned IRQ_W = 10;
  localparam int unsigned FAULT_W = 4;

  function automatic lhs_tables_t tables_reset();
    lhs_tables_t t;
    for (int p = 0; p < NUM_PART; p++) begin
      t.base[p]  = BASE_RESET;
      t.mbase[p] = MEM_BASE_RESET;
    end
    for (int k = 0; k < NUM_LAUNCH; k++) begin
      t.factor[k][TOGGLE_PLAIN] = 4'd8;
      t.factor[k][TOGGLE_HALF]  = 4'd4;
      t.factor[k][TOGGLE_QUART] = 4'd2;
      t.factor[k][TOGGLE_EIGHT] = 4'd1;
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      t.level_budget[l] = BUDGET_RESET;
    end
    t.cap       = BUDGET_RESET;
    t.ramp_step = BUDGET_RESET;
    return t;
  endfunction

  // Byte-lane merge for writable fields
  function automatic logic [31:0] lane_merge(input logic [31:0] old_value,
                                             input logic [31:0] new_value, input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Word address of the memory base cost of partition 0 to 23, which straddles
  // two 32-word blocks
  function automatic logic mem_base_hit(input logic [9:0] word);
    return (word >= WORD_MEM_BASE_COST) && (word < WORD_MEM_BASE_COST + 10'(NUM_PART));
  endfunction

  // Reads one shadow-table register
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
    end else if (word[9:3] == WORD_MODE_FACTOR[9:3]) begin
      result = {1'b1, 28'd0, t.factor[word[2]][word[1:0]]};
    end else if (mem_base_hit(word)) begin
      for (int p = 0; p < NUM_PART; p++) begin
        if (word == WORD_MEM_BASE_COST + 10'(p)) begin
          result = {1'b1, 22'd0, t.mbase[p]};
        end
      end
    end
    return result;
  endfunction

  // Whether a word address holds one of the registers that table_read reads
  function automatic logic table_hit(input logic [9:0] word);
    return (word == WORD_RAMP_STEP) || (word == WORD_BUDGET_CAP)
           || (word[9:3] == WORD_LEVEL_BUDGET[9:3])
           || ((word[9:5] == BLOCK_BASE_COST) && (word[4:0] < 5'(NUM_PART)))
           || (word[9:3] == WORD_MODE_FACTOR[9:3]) || mem_base_hit(word);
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
      ADDR_RING_HEAD:
      flags = 2'b10;
      ADDR_CTRL, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_FAULT_STATUS, ADDR_FAULT_ENABLE,
      ADDR_CMD_ADDR, ADDR_CMD_PUSH, ADDR_CMD_CANCEL, ADDR_ABORT, ADDR_RELEASE, ADDR_COMMIT,
      ADDR_WAIT_BOUND, ADDR_RING_BASE, ADDR_RING_SIZE, ADDR_RING_TAIL, ADDR_UNVERIFIED:
      flags = 2'b11;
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

endpackage

// =============================================================================
// lhs_tb_regs.svh
// Register map and software operations of the environment
// =============================================================================

// Included inside lhs_env.

// ===========================================================================
// Register map
// ===========================================================================

localparam logic [11:0] R_ID            = 12'h000;
localparam logic [11:0] R_VERSION       = 12'h004;
localparam logic [11:0] R_CTRL          = 12'h008;
localparam logic [11:0] R_STATUS        = 12'h00c;
localparam logic [11:0] R_IRQ_STATUS    = 12'h010;
localparam logic [11:0] R_IRQ_ENABLE    = 12'h014;
localparam logic [11:0] R_FAULT_STATUS  = 12'h018;
localparam logic [11:0] R_FAULT_ENABLE  = 12'h01c;
localparam logic [11:0] R_CMD_ADDR      = 12'h020;
localparam logic [11:0] R_CMD_PUSH      = 12'h024;
localparam logic [11:0] R_CMD_CANCEL    = 12'h028;
localparam logic [11:0] R_QUEUE_STATUS  = 12'h02c;
localparam logic [11:0] R_ABORT         = 12'h030;
localparam logic [11:0] R_RELEASE       = 12'h034;
localparam logic [11:0] R_HELD          = 12'h038;
localparam logic [11:0] R_ACTIVE        = 12'h03c;
localparam logic [11:0] R_BUDGET        = 12'h040;
localparam logic [11:0] R_HELD_TOTAL    = 12'h044;
localparam logic [11:0] R_COMMIT        = 12'h048;
localparam logic [11:0] R_WAIT_BOUND    = 12'h04c;
localparam logic [11:0] R_RAMP_STEP     = 12'h050;
localparam logic [11:0] R_BUDGET_CAP    = 12'h054;
localparam logic [11:0] R_LEVEL_BUDGET  = 12'h060;
localparam logic [11:0] R_BASE_COST     = 12'h080;
localparam logic [11:0] R_MODE_FACTOR   = 12'h0e0;
localparam logic [11:0] R_CGROUP        = 12'h100;
localparam logic [11:0] R_RING_BASE     = 12'h120;
localparam logic [11:0] R_RING_SIZE     = 12'h124;
localparam logic [11:0] R_RING_HEAD     = 12'h128;
localparam logic [11:0] R_RING_TAIL     = 12'h12c;
localparam logic [11:0] R_UNVERIFIED    = 12'h130;
localparam logic [11:0] R_MEM_BASE_COST = 12'h140;
localparam logic [11:0] R_TRIG_MERGED   = 12'h058;
localparam logic [11:0] R_TRIG_DROPPED  = 12'h05c;
localparam logic [11:0] R_TEMPLATE_CMD  = 12'h200;
localparam logic [11:0] R_TEMPLATE_ADDR = 12'h280;
localparam logic [11:0] R_PART_STATUS   = 12'h300;
localparam logic [11:0] R_PART_TOKENS   = 12'h380;
localparam logic [11:0] R_PERIOD        = 12'h400;
localparam logic [11:0] R_IN_FORCE      = 12'h600;

localparam logic [31:0] ID_VALUE        = 32'h4C48_5342;
localparam logic [31:0] VERSION_VALUE   = 32'h0001_0002;

// IRQ_STATUS bits
localparam int unsigned IRQ_SESSION_DONE      = 0;
localparam int unsigned IRQ_SESSION_FAIL      = 1;
localparam int unsigned IRQ_BAD_DESCRIPTOR    = 2;
localparam int unsigned IRQ_QUIESCE_TIMEOUT   = 3;
localparam int unsigned IRQ_UNFUNDABLE        = 4;
localparam int unsigned IRQ_RECORD_LOST       = 5;
localparam int unsigned IRQ_PUSH_REFUSED      = 6;
localparam int unsigned IRQ_RECORD_WRITTEN    = 8;
localparam int unsigned IRQ_UNVERIFIED_REPAIR = 9;

// PART_STATUS bits
localparam int unsigned PART_STATUS_KIND    = 19;

// Registers with their reset values, for the reset checks
typedef struct {
  logic [11:0] addr;
  logic [31:0] value;
} reg_reset_t;

function void reset_values(ref reg_reset_t regs[$]);
  regs.delete();
  regs.push_back('{R_ID,           ID_VALUE});
  regs.push_back('{R_VERSION,      VERSION_VALUE});
  regs.push_back('{R_CTRL,         32'h0});
  regs.push_back('{R_STATUS,       32'h40});
  regs.push_back('{R_IRQ_STATUS,   32'h0});
  regs.push_back('{R_IRQ_ENABLE,   32'h0});
  regs.push_back('{R_FAULT_STATUS, 32'h0});
  regs.push_back('{R_FAULT_ENABLE, 32'hf});
  regs.push_back('{R_CMD_ADDR,     32'h0});
  regs.push_back('{R_QUEUE_STATUS, 32'h200});
  regs.push_back('{R_ACTIVE,       32'h0});
  regs.push_back('{R_HELD_TOTAL,   32'h0});
  regs.push_back('{R_COMMIT,       32'h0});
  regs.push_back('{R_WAIT_BOUND,   32'h0010_0000});
  regs.push_back('{R_RAMP_STEP,    32'h3ff});
  regs.push_back('{R_BUDGET_CAP,   32'h3ff});
  regs.push_back('{R_RING_BASE,    32'h0});
  regs.push_back('{R_RING_SIZE,    32'h0});
  regs.push_back('{R_RING_HEAD,    32'h0});
  regs.push_back('{R_RING_TAIL,    32'h0});
  regs.push_back('{R_UNVERIFIED,   32'h0});
  regs.push_back('{R_BASE_COST,    32'h40});
  for (int n = 0; n < NUM_LAUNCH * NUM_MODES; n++) begin
    regs.push_back('{R_MODE_FACTOR + 12'(n * 4), 32'h8 >> (n % NUM_MODES)});
    regs.push_back('{R_MODE_FACTOR + R_IN_FORCE + 12'(n * 4), 32'h8 >> (n % NUM_MODES)});
  end
  regs.push_back('{R_LEVEL_BUDGET, 32'h3ff});
  regs.push_back('{R_CGROUP,       32'h0});
  regs.push_back('{R_MEM_BASE_COST, 32'h40});
  regs.push_back('{R_MEM_BASE_COST + R_IN_FORCE, 32'h40});
endfunction

// ===========================================================================
// Programming
// ===========================================================================

task program_tables();
  for (int p = 0; p < NUM_PART; p++) begin
    apb.wr(R_BASE_COST + 12'(p * 4), 32'(base[p]));
    apb.wr(R_MEM_BASE_COST + 12'(p * 4), 32'(mbase[p]));
  end
  for (int m = 0; m < NUM_MODES; m++) begin
    apb.wr(R_MODE_FACTOR + 12'(m * 4), 32'(factor[m]));
    apb.wr(R_MODE_FACTOR + 12'((NUM_MODES + m) * 4), 32'(los_factor[m]));
  end
  for (int l = 0; l < NUM_LEVELS; l++) begin
    apb.wr(R_LEVEL_BUDGET + 12'(l * 4), 32'(level_budget[l]));
  end
  apb.wr(R_BUDGET_CAP, 32'(cap));
  apb.wr(R_RAMP_STEP, 32'(ramp_step));
  commit();
endtask

// Commit and wait until the tables are in force
task commit();
  logic [31:0] v;
  int unsigned n;
  apb.wr(R_COMMIT, 32'h1);
  n = 0;
  do begin
    apb.rd(R_COMMIT, v);
    n++;
  end while (v[0] && n < 20000);
  tb_check(!v[0], "REG-18: commit never applied");
endtask

task program_all();
  program_tables();
  for (int g = 0; g < NUM_CGROUPS; g++) begin
    apb.wr(R_CGROUP + 12'(g * 4), 32'(cgroup[g]));
  end
  apb.wr(R_WAIT_BOUND, 32'(wait_bound));
  apb.wr(R_RING_BASE, ring_base);
  apb.wr(R_RING_SIZE, 32'(ring_size));
  apb.wr(R_RING_TAIL, 32'(ring_tail));
  apb.wr(R_IRQ_ENABLE, 32'h0000_00ff);
  apb.wr(R_CTRL, 32'h1);
endtask

// CMD_PUSH and TEMPLATE_CMD words. LAUNCH goes out as the session holds it,
// also for a memory session, whose register stores 0 (REG-10).
function logic [31:0] cmd_word(lhs_session s);
  return {11'h0, s.target_div, 2'h0, s.launch, s.kind, 2'h0, s.mode, 3'h0, s.part};
endfunction

// With stored set, the value that TEMPLATE_CMD reads back after the write
function logic [31:0] template_word(lhs_session s, bit stored = 1'b0);
  logic [31:0] w = cmd_word(s) & 32'h001f_3300;
  if (stored && s.kind == KIND_MEMORY) begin
    w[13] = 1'b0;
  end
  return w;
endfunction

task push_cmd(lhs_session s, output bit err);
  bit e1;
  apb.write(R_CMD_ADDR, s.desc_addr, e1);
  apb.write(R_CMD_PUSH, cmd_word(s), err);
  err = err | e1;
endtask

task read_ring_head(output logic [31:0] head);
  apb.rd(R_RING_HEAD, head);
  head = head & 32'hffff;
endtask

task write_ring_tail(int unsigned tail);
  apb.wr(R_RING_TAIL, 32'(tail));
endtask

task read_held_total(output int unsigned held);
  logic [31:0] v;
  apb.rd(R_HELD_TOTAL, v);
  held = v[17:0];
endtask

task read_budget(output int unsigned in_force, output int unsigned acked);
  logic [31:0] v;
  apb.rd(R_BUDGET, v);
  in_force = v[9:0];
  acked    = v[25:16];
endtask

// Every register listed against its reset value. An engine keeps its
// unverified-repair flag over a central reset and reports it again when its
// link returns (PAR-25, REG-9a), so UNVERIFIED may show the partitions of
// unverified_may by the time it is read.
task check_reset_values(string when, logic [NUM_PART-1:0] unverified_may = '0);
  reg_reset_t  regs[$];
  logic [31:0] v;
  reset_values(regs);
  foreach (regs[i]) begin
    apb.rd(regs[i].addr, v);
    if (regs[i].addr == R_UNVERIFIED) begin
      v = v & ~32'(unverified_may);
    end
    tb_check(v === regs[i].value,
             $sformatf("REG-21: %s, register 0x%03h reads %08h, reset value %08h", when,
                       regs[i].addr, v, regs[i].value));
  end
endtask

task sw_abort(int unsigned p);
  apb.wr(R_ABORT, 32'(p));
endtask

task sw_release(int unsigned p);
  apb.wr(R_RELEASE, 32'(p));
endtask

// ===========================================================================
// TAP
// ===========================================================================

localparam int unsigned TAP_IR_W         = 5;
localparam logic [31:0] TAP_IDCODE       = 32'h14C4_8001;
localparam logic [4:0]  TAP_IR_IDCODE    = 5'h01;
localparam logic [4:0]  TAP_IR_REG       = 5'h08;
localparam logic [4:0]  TAP_IR_SIB       = 5'h09;
localparam logic [4:0]  TAP_IR_BYPASS    = 5'h1f;
localparam int unsigned TAP_REG_DR_W     = 45;

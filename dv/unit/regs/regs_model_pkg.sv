// =============================================================================
// regs_model_pkg.sv
// Register file and command queue reference model
// =============================================================================

package regs_model_pkg;

  import lhs_pkg::*;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO,
    ACC_W1S
  } access_e;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int ID           = 'h000;
  localparam int VERSION      = 'h004;
  localparam int CTRL         = 'h008;
  localparam int STATUS       = 'h00C;
  localparam int IRQ_STATUS   = 'h010;
  localparam int IRQ_ENABLE   = 'h014;
  localparam int FAULT_STATUS = 'h018;
  localparam int FAULT_ENABLE = 'h01C;
  localparam int CMD_ADDR     = 'h020;
  localparam int CMD_PUSH     = 'h024;
  localparam int CMD_CANCEL   = 'h028;
  localparam int QUEUE_STATUS = 'h02C;
  localparam int ABORT        = 'h030;
  localparam int RELEASE      = 'h034;
  localparam int HELD         = 'h038;
  localparam int ACTIVE       = 'h03C;
  localparam int BUDGET       = 'h040;
  localparam int HELD_TOTAL   = 'h044;
  localparam int COMMIT       = 'h048;
  localparam int WAIT_BOUND   = 'h04C;
  localparam int RAMP_STEP    = 'h050;
  localparam int BUDGET_CAP   = 'h054;
  localparam int TRIG_MERGED  = 'h058;
  localparam int TRIG_DROPPED = 'h05C;
  localparam int LEVEL_BUDGET = 'h060;
  localparam int BASE_COST    = 'h080;
  localparam int MODE_FACTOR  = 'h0E0;
  localparam int CGROUP       = 'h100;
  localparam int RING_BASE    = 'h120;
  localparam int RING_SIZE    = 'h124;
  localparam int RING_HEAD    = 'h128;
  localparam int RING_TAIL    = 'h12C;
  localparam int UNVERIFIED   = 'h130;
  localparam int MEM_BASE     = 'h140;
  localparam int TEMPLATE_CMD = 'h200;
  localparam int TEMPLATE_ADR = 'h280;
  localparam int PART_STATUS  = 'h300;
  localparam int PART_TOKENS  = 'h380;
  localparam int PERIOD       = 'h400;
  localparam int FORCE_VIEW   = 'h600;

  // Inputs that read-only registers reflect
  class regs_inputs;
    lhs_part_status_t part_status [NUM_PART];
    lhs_pwr_status_t  pwr_status;
    logic [COST_W-1:0] part_tokens [NUM_PART];
    logic [15:0]      ring_head;
    bit               tap_lock;
  endclass

  class regs_model;

    access_e   acc   [int];
    bit [31:0] mask  [int];
    bit [31:0] rstv  [int];
    bit [31:0] value [int];
    bit [31:0] force_value [int];

    bit        commit_pending;
    bit [15:0] merged;
    bit [15:0] dropped;

    // Queue slots and their age stamps
    bit        q_valid [QUEUE_DEPTH];
    lhs_cmd_t  q_cmd   [QUEUE_DEPTH];
    longint    q_stamp [QUEUE_DEPTH];
    longint    stamp;

    // Pulses the last access produced
    bit        abort_pulse;
    bit        release_pulse;
    int        pulse_part;
    bit        push_refused;

    regs_inputs in;

    function new(regs_inputs inputs);
      in = inputs;
      build();
      reset();
    endfunction

    function void add(int addr, access_e a, bit [31:0] m, bit [31:0] r);
      acc[addr]  = a;
      mask[addr] = m;
      rstv[addr] = r;
    endfunction

    function bit is_shadow(int addr);
      return (addr == RAMP_STEP) || (addr == BUDGET_CAP)
          || (addr >= LEVEL_BUDGET && addr < LEVEL_BUDGET + 4 * NUM_LEVELS)
          || (addr >= BASE_COST && addr < BASE_COST + 4 * NUM_PART)
          || (addr >= MODE_FACTOR && addr < MODE_FACTOR + 4 * NUM_LAUNCH * NUM_MODES)
          || (addr >= MEM_BASE && addr < MEM_BASE + 4 * NUM_PART);
    endfunction

    function void build();
      add(ID,           ACC_RO,  32'hFFFF_FFFF, 32'h4C48_5342);
      add(VERSION,      ACC_RO,  32'hFFFF_FFFF, 32'h0001_0002);
      add(CTRL,         ACC_RW,  32'h0000_0001, 32'h0);
      add(STATUS,       ACC_RO,  32'h0000_1FFF, 32'h0);
      add(IRQ_STATUS,   ACC_W1C, 32'h0000_03FF, 32'h0);
      add(IRQ_ENABLE,   ACC_RW,  32'h0000_03FF, 32'h0);
      add(FAULT_STATUS, ACC_W1C, 32'h0000_000F, 32'h0);
      add(FAULT_ENABLE, ACC_RW,  32'h0000_000F, 32'hF);
      add(CMD_ADDR,     ACC_RW,  32'hFFFF_FFC0, 32'h0);
      add(CMD_PUSH,     ACC_WO,  32'h001F_331F, 32'h0);
      add(CMD_CANCEL,   ACC_WO,  32'h0000_001F, 32'h0);
      add(QUEUE_STATUS, ACC_RO,  32'h0000_031F, 32'h0);
      add(ABORT,        ACC_WO,  32'h0000_001F, 32'h0);
      add(RELEASE,      ACC_WO,  32'h0000_001F, 32'h0);
      add(HELD,         ACC_RO,  32'h00FF_FFFF, 32'h0);
      add(ACTIVE,       ACC_RO,  32'h00FF_FFFF, 32'h0);
      add(BUDGET,       ACC_RO,  32'h73FF_03FF, 32'h0);
      add(HELD_TOTAL,   ACC_RO,  32'h0003_FFFF, 32'h0);
      add(COMMIT,       ACC_W1S, 32'h0000_0001, 32'h0);
      add(WAIT_BOUND,   ACC_RW,  32'h00FF_FFFF, 32'h0010_0000);
      add(RAMP_STEP,    ACC_RW,  32'h0000_03FF, 32'd1023);
      add(BUDGET_CAP,   ACC_RW,  32'h0000_03FF, 32'd1023);
      add(TRIG_MERGED,  ACC_RO,  32'h0000_FFFF, 32'h0);
      add(TRIG_DROPPED, ACC_RO,  32'h0000_FFFF, 32'h0);
      for (int l = 0; l < NUM_LEVELS; l++) begin
        add(LEVEL_BUDGET + 4 * l, ACC_RW, 32'h3FF, 32'd1023);
      end
      for (int p = 0; p < NUM_PART; p++) begin
        add(BASE_COST + 4 * p,    ACC_RW, 32'h3FF, 32'd64);
        add(TEMPLATE_CMD + 4 * p, ACC_RW, 32'h001F_3300, 32'h0010_0000);
        add(TEMPLATE_ADR + 4 * p, ACC_RW, 32'hFFFF_FFC0, 32'h0);
        add(PERIOD + 4 * p,       ACC_RW, 32'hFFFF_FFFF, 32'h0);
        add(PART_STATUS + 4 * p,  ACC_RO, 32'h000F_FFFF, 32'h0);
        add(PART_TOKENS + 4 * p,  ACC_RO, 32'h0000_1FFF, 32'h0);
        add(MEM_BASE + 4 * p,     ACC_RW, 32'h3FF, 32'd64);
      end
      // Entry n prices launch n / 4 in mode n mod 4, both launch kinds resetting to 8, 4, 2, 1
      for (int n = 0; n < NUM_LAUNCH * NUM_MODES; n++) begin
        add(MODE_FACTOR + 4 * n, ACC_RW, 32'hF, 32'(8 >> (n % NUM_MODES)));
      end
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        add(CGROUP + 4 * g, ACC_RW, 32'h00FF_FFFF, 32'h0);
      end
      add(RING_BASE, ACC_RW, 32'hFFFF_FFE0, 32'h0);
      add(RING_SIZE, ACC_RW, 32'h0000_FFFF, 32'h0);
      add(RING_HEAD, ACC_RO, 32'h0000_FFFF, 32'h0);
      add(RING_TAIL, ACC_RW, 32'h0000_FFFF, 32'h0);
      add(UNVERIFIED, ACC_W1C, 32'h00FF_FFFF, 32'h0);
      foreach (acc[a]) begin
        if (is_shadow(a)) begin
          add(a + FORCE_VIEW, ACC_RO, mask[a], rstv[a]);
        end
      end
    endfunction

    function void reset();
      foreach (acc[a]) begin
        value[a] = rstv[a];
      end
      force_value.delete();
      commit_pending = 0;
      merged         = 0;
      dropped        = 0;
      stamp          = 0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        q_valid[i] = 0;
        q_cmd[i]   = '0;
        q_stamp[i] = 0;
      end
    endfunction

    function bit mapped(int addr);
      return acc.exists(addr);
    endfunction

    function int q_count();
      int n = 0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        n += int'(q_valid[i]);
      end
      return n;
    endfunction

    function bit [31:0] strobe_mask(bit [3:0] strb);
      bit [31:0] m;
      for (int b = 0; b < 4; b++) begin
        m[8*b +: 8] = strb[b] ? 8'hFF : 8'h00;
      end
      return m;
    endfunction

    // Value a read returns now
    function bit [31:0] read_value(int addr);
      bit [31:0] v;
      int        n;
      n = q_count();
      if (!mapped(addr)) begin
        return '0;
      end
      if (acc[addr] == ACC_WO) begin
        return '0;
      end
      if (addr >= FORCE_VIEW) begin
        return force_read(addr);
      end
      case (addr)
        STATUS: begin
          v = '0;
          v[0]    = commit_pending;
          v[1]    = in.pwr_status.cut_active;
          v[2]    = in.pwr_status.reserve_active;
          v[3]    = in.pwr_status.grants_stopped;
          v[4]    = in.tap_lock;
          v[5]    = n == QUEUE_DEPTH;
          v[6]    = n == 0;
          v[7]    = value[CTRL][0];
          v[12:8] = 5'(n);
          return v;
        end
        QUEUE_STATUS: begin
          v = '0;
          v[4:0] = 5'(n);
          v[8]   = n == QUEUE_DEPTH;
          v[9]   = n == 0;
          return v;
        end
        HELD: begin
          v = '0;
          for (int p = 0; p < NUM_PART; p++) begin
            v[p] = in.part_status[p].held;
          end
          return v;
        end
        ACTIVE: begin
          v = '0;
          for (int p = 0; p < NUM_PART; p++) begin
            v[p] = in.part_status[p].row != ROW_IDLE;
          end
          return v;
        end
        BUDGET: begin
          v = '0;
          v[9:0]   = in.pwr_status.budget_in_force;
          v[25:16] = in.pwr_status.budget_acked;
          v[30:28] = in.pwr_status.level;
          return v;
        end
        HELD_TOTAL:   return 32'(in.pwr_status.held_total);
        COMMIT:       return 32'(commit_pending);
        TRIG_MERGED:  return 32'(merged);
        TRIG_DROPPED: return 32'(dropped);
        RING_HEAD:    return 32'(in.ring_head);
        default: ;
      endcase
      if (addr >= PART_STATUS && addr < PART_STATUS + 4 * NUM_PART) begin
        return 32'(in.part_status[(addr - PART_STATUS) / 4]);
      end
      if (addr >= PART_TOKENS && addr < PART_TOKENS + 4 * NUM_PART) begin
        return 32'(in.part_tokens[(addr - PART_TOKENS) / 4]);
      end
      return value[addr];
    endfunction

    function bit [31:0] force_read(int addr);
      if (force_value.exists(addr)) begin
        return force_value[addr];
      end
      return rstv[addr];
    endfunction

    // One access at its execution edge; returns the error flag
    function bit access(bit write, int addr, bit [31:0] wdata, bit [3:0] strb,
                        bit [QUEUE_DEPTH-1:0] inflight, bit remove, int remove_idx,
                        output bit [31:0] rdata);
      bit [31:0] m;
      bit [31:0] wbits;
      bit [31:0] merged_value;
      int        part;
      int        div;
      bit        err;
      abort_pulse   = 0;
      release_pulse = 0;
      push_refused  = 0;
      rdata         = '0;
      addr          = addr & ~3;
      if (!mapped(addr)) begin
        return 1;
      end
      if (!write) begin
        rdata = read_value(addr);
        return 0;
      end
      if (acc[addr] == ACC_RO) begin
        return 1;
      end
      m     = strobe_mask(strb);
      wbits = wdata & m;
      part  = int'(wbits[4:0]);
      case (acc[addr])
        ACC_RW: begin
          merged_value = ((value[addr] & ~m) | (wdata & m)) & mask[addr];
          if (addr >= TEMPLATE_CMD && addr < TEMPLATE_CMD + 4 * NUM_PART) begin
            div = int'(merged_value[20:16]);
            if (div < DIV_MIN || div > DIV_MAX) begin
              return 1;
            end

            // A memory template stores LAUNCH as 0 (LS2)
            if (merged_value[12]) begin
              merged_value[13] = 1'b0;
            end
          end
          value[addr] = merged_value;
          return 0;
        end
        ACC_W1C: begin
          value[addr] = value[addr] & ~wbits;
          return 0;
        end
        ACC_W1S: begin
          if (wbits[0]) begin
            commit_pending = 1;
          end
          return 0;
        end
        default: ;
      endcase
      case (addr)
        CMD_PUSH: begin
          div = int'(wbits[20:16]);
          err = (q_count() == QUEUE_DEPTH) || (part >= NUM_PART) || (div < DIV_MIN) || (div > DIV_MAX);
          if (err) begin
            push_refused = 1;
            return 1;
          end
          for (int i = 0; i < QUEUE_DEPTH; i++) begin
            if (!q_valid[i]) begin
              q_valid[i]            = 1;
              q_cmd[i].kind         = sess_kind_e'(wbits[12]);
              q_cmd[i].launch       = launch_e'(wbits[13] && !wbits[12]);
              q_cmd[i].part         = PART_W'(part);
              q_cmd[i].mode         = toggle_mode_e'(wbits[9:8]);
              q_cmd[i].target_div   = DIV_W'(div);
              q_cmd[i].desc_addr    = value[CMD_ADDR];
              q_stamp[i]            = ++stamp;
              break;
            end
          end
          return 0;
        end
        CMD_CANCEL: begin
          if (part >= NUM_PART) begin
            return 1;
          end
          for (int i = 0; i < QUEUE_DEPTH; i++) begin
            if (q_valid[i] && (int'(q_cmd[i].part) == part)
                && (inflight[i] || (remove && remove_idx == i))) begin
              return 1;
            end
          end
          for (int i = 0; i < QUEUE_DEPTH; i++) begin
            if (q_valid[i] && int'(q_cmd[i].part) == part) begin
              q_valid[i] = 0;
            end
          end
          return 0;
        end
        ABORT, RELEASE: begin
          if (part >= NUM_PART) begin
            return 1;
          end
          abort_pulse   = addr == ABORT;
          release_pulse = addr == RELEASE;
          pulse_part    = part;
          return 0;
        end
        default: return 0;
      endcase
    endfunction

    // Hardware sets, applied after the access of the same edge, so a set
    // wins over a clear at that edge
    function void hw_set(lhs_events_t ev, bit drop, bit [NUM_PART-1:0] unverified = '0);
      bit [31:0] irq;
      bit [31:0] fault;
      irq      = '0;
      irq[0]   = ev.session_done;
      irq[1]   = ev.session_fail;
      irq[2]   = ev.bad_descriptor;
      irq[3]   = ev.quiesce_timeout;
      irq[4]   = ev.unfundable;
      irq[5]   = ev.record_lost;
      irq[6]   = push_refused;
      irq[7]   = drop;
      irq[8]   = ev.record_written;
      irq[9]   = |unverified;
      fault    = '0;
      fault[0] = ev.axi_error;
      fault[1] = ev.engine_reset;
      fault[2] = ev.link_down;
      fault[3] = ev.invalid_state;
      value[IRQ_STATUS]   |= irq;
      value[FAULT_STATUS] |= fault;
      value[UNVERIFIED]   |= 32'(unverified);
      push_refused = 0;
    endfunction

    function void commit_apply();
      foreach (acc[a]) begin
        if (is_shadow(a)) begin
          force_value[a + FORCE_VIEW] = value[a];
        end
      end
      commit_pending = 0;
    endfunction

    // A periodic trigger merges with a queued command of its partition, kind
    // and launch kind (REG-15, MBS-9)
    function bit trigger_merges(int part, sess_kind_e kind, launch_e launch, int except = -1);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (i != except && q_valid[i] && int'(q_cmd[i].part) == part && q_cmd[i].kind == kind
            && q_cmd[i].launch == launch) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // TRIG_MERGED and TRIG_DROPPED after n more triggers, saturating at 0xFFFF
    function bit [15:0] count_add(bit [15:0] count, int n);
      return (int'(count) + n > 'hFFFF) ? 16'hFFFF : 16'(int'(count) + n);
    endfunction

    function void remove(int idx);
      q_valid[idx] = 0;
    endfunction

    function bit irq();
      return (value[IRQ_STATUS] & value[IRQ_ENABLE]) != 0;
    endfunction

    function bit fault();
      return (value[FAULT_STATUS] & value[FAULT_ENABLE]) != 0;
    endfunction

    // Expected tables in force or in the shadow
    function lhs_tables_t tables(bit shadow);
      lhs_tables_t t;
      int          off;
      off = shadow ? 0 : FORCE_VIEW;
      t.ramp_step = BUDGET_W'(get(RAMP_STEP + off));
      t.cap       = BUDGET_W'(get(BUDGET_CAP + off));
      for (int l = 0; l < NUM_LEVELS; l++) begin
        t.level_budget[l] = BUDGET_W'(get(LEVEL_BUDGET + 4 * l + off));
      end
      for (int p = 0; p < NUM_PART; p++) begin
        t.base[p]  = BASE_W'(get(BASE_COST + 4 * p + off));
        t.mbase[p] = BASE_W'(get(MEM_BASE + 4 * p + off));
      end
      for (int l = 0; l < NUM_LAUNCH; l++) begin
        for (int m = 0; m < NUM_MODES; m++) begin
          t.factor[l][m] = FACTOR_W'(get(MODE_FACTOR + 4 * (NUM_MODES * l + m) + off));
        end
      end
      return t;
    endfunction

    function bit [31:0] get(int addr);
      if (addr >= FORCE_VIEW) begin
        return force_read(addr);
      end
      return value[addr];
    endfunction

    function lhs_cfg_t cfg();
      lhs_cfg_t c;
      c.enable     = value[CTRL][0];
      c.wait_bound = WAIT_BOUND_W'(value[WAIT_BOUND]);
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        c.cgroup[g] = NUM_PART'(value[CGROUP + 4 * g]);
      end
      c.ring_base = value[RING_BASE];
      c.ring_size = 16'(value[RING_SIZE]);
      c.ring_tail = 16'(value[RING_TAIL]);
      return c;
    endfunction

  endclass

endpackage

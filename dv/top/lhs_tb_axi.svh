// =============================================================================
// lhs_tb_axi.svh
// AXI4 subordinate memory model
// =============================================================================

// ===========================================================================
// Transactions
// ===========================================================================

class lhs_axi_burst;
  logic [AXI_ID_W-1:0]   id;
  logic [AXI_ADDR_W-1:0] addr;
  int unsigned           beats;
  int unsigned           sent;
  longint unsigned       ready_at;
  logic [1:0]            resp;
  logic [1:0]            beat_resp[$];
  logic [63:0]           data[$];
  logic [7:0]            strb[$];
endclass

class lhs_axi_err_range;
  logic [AXI_ADDR_W-1:0] lo;
  logic [AXI_ADDR_W-1:0] hi;
  logic [1:0]            resp;
  bit                    on_read;
  bit                    on_write;
endclass

// ===========================================================================
// Memory model
// ===========================================================================

class lhs_axi_mem;

  virtual lhs_axi_if vif;

  // Sparse memory of 64-bit words
  logic [63:0]        mem[logic [AXI_ADDR_W-4:0]];

  // Knobs
  int unsigned        ar_ready_pct;
  int unsigned        aw_ready_pct;
  int unsigned        w_ready_pct;
  int unsigned        b_ready_pct;
  int unsigned        r_gap_pct;
  int unsigned        lat_min;
  int unsigned        lat_max;
  bit                 reorder;
  bit                 interleave;
  lhs_axi_err_range   errs[$];

  // State
  lhs_axi_burst       rd_q[$];
  lhs_axi_burst       rd_cur;
  lhs_axi_burst       aw_q[$];
  lhs_axi_burst       b_q[$];
  logic [63:0]        w_data[$];
  logic [7:0]         w_strb[$];
  bit                 w_last[$];
  longint unsigned    cycle;

  // Observations
  lhs_axi_burst       writes[$];
  lhs_axi_burst       last_write[logic [AXI_ADDR_W-1:0]];
  int unsigned        reads_issued;
  int unsigned        reads_err;
  int unsigned        max_outstanding;
  int unsigned        ids_seen;
  int unsigned        read_count[logic [AXI_ADDR_W-4:0]];
  bit                 log_reads;
  lhs_axi_burst       read_log[$];
  logic [AXI_ADDR_W-1:0] ar_addrs[$];

  function new(virtual lhs_axi_if vif);
    this.vif          = vif;
    this.ar_ready_pct = 70;
    this.aw_ready_pct = 70;
    this.w_ready_pct  = 70;
    this.b_ready_pct  = 70;
    this.r_gap_pct    = 20;
    this.lat_min      = 2;
    this.lat_max      = 30;
    this.reorder      = 1'b1;
    this.interleave   = 1'b1;
  endfunction

  function int unsigned times_read(logic [AXI_ADDR_W-1:0] addr);
    if (read_count.exists(addr[AXI_ADDR_W-1:3])) begin
      return read_count[addr[AXI_ADDR_W-1:3]];
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------

  function void write64(logic [AXI_ADDR_W-1:0] addr, logic [63:0] data);
    mem[addr[AXI_ADDR_W-1:3]] = data;
  endfunction

  function logic [63:0] read64(logic [AXI_ADDR_W-1:0] addr);
    if (mem.exists(addr[AXI_ADDR_W-1:3])) begin
      return mem[addr[AXI_ADDR_W-1:3]];
    end
    return 64'h0;
  endfunction

  function void add_error(logic [AXI_ADDR_W-1:0] lo, logic [AXI_ADDR_W-1:0] hi,
                          logic [1:0] resp, bit on_read, bit on_write);
    lhs_axi_err_range e = new();
    e.lo       = lo;
    e.hi       = hi;
    e.resp     = resp;
    e.on_read  = on_read;
    e.on_write = on_write;
    errs.push_back(e);
  endfunction

  function logic [1:0] resp_for(logic [AXI_ADDR_W-1:0] addr, bit is_read);
    foreach (errs[i]) begin
      if (addr >= errs[i].lo && addr <= errs[i].hi
          && ((is_read && errs[i].on_read) || (!is_read && errs[i].on_write))) begin
        return errs[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus
  // ---------------------------------------------------------------------------

  function void quiet();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
  endfunction

  function void flush();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    rd_cur = null;
  endfunction

  function int unsigned outstanding();
    return rd_q.size() + (rd_cur != null ? 1 : 0);
  endfunction

  task run();
    quiet();
    forever begin
      @(posedge vif.clk_i);
      cycle++;
      if (!vif.rst_ni) begin
        flush();
        quiet();
        continue;
      end
      step_ar();
      step_r();
      step_aw();
      step_w();
      step_b();
    end
  endtask

  function void step_ar();
    if (vif.arvalid && vif.arready) begin
      lhs_axi_burst b = new();
      b.id       = vif.arid;
      b.addr     = vif.araddr;
      b.beats    = int'(vif.arlen) + 1;
      b.ready_at = cycle + tb_range(lat_min, lat_max);
      b.resp     = AXI_RESP_OKAY;
      for (int i = 0; i < b.beats; i++) begin
        logic [AXI_ADDR_W-1:0] a = vif.araddr + 32'(i * 8);
        b.data.push_back(read64(a));
        b.beat_resp.push_back(resp_for(a, 1'b1));
        if (b.beat_resp[i] != AXI_RESP_OKAY) begin
          b.resp = b.beat_resp[i];
        end
        if (read_count.exists(a[AXI_ADDR_W-1:3])) begin
          read_count[a[AXI_ADDR_W-1:3]]++;
        end else begin
          read_count[a[AXI_ADDR_W-1:3]] = 1;
        end
      end
      foreach (rd_q[i]) begin
        if (rd_q[i].id == b.id) begin
          tb_error($sformatf("AXI read ID %0d reused while outstanding", b.id));
        end
      end
      if (rd_cur != null && rd_cur.id == b.id) begin
        tb_error($sformatf("AXI read ID %0d reused while outstanding", b.id));
      end
      ids_seen |= 1 << b.id;
      rd_q.push_back(b);
      ar_addrs.push_back(b.addr);
      if (log_reads) begin
        read_log.push_back(b);
      end
      reads_issued++;
      if (outstanding() > max_outstanding) begin
        max_outstanding = outstanding();
      end
      if (outstanding() > AXI_MAX_OUTST) begin
        tb_error($sformatf("AXI reads outstanding %0d above %0d", outstanding(), AXI_MAX_OUTST));
      end
    end
    vif.arready <= tb_chance(ar_ready_pct);
  endfunction

  function void step_r();
    // A beat on a stalled cycle stays presented
    if (vif.rvalid && !vif.rready) begin
      return;
    end

    // Beat accepted on this edge
    if (vif.rvalid && vif.rready && rd_cur != null) begin
      rd_cur.sent++;
      if (rd_cur.sent == rd_cur.beats) begin
        if (rd_cur.resp != AXI_RESP_OKAY) begin
          reads_err++;
        end
        rd_cur = null;
      end else if (interleave && tb_chance(30)) begin
        // Beat-by-beat interleaving across IDs (MEM-8)
        rd_q.push_back(rd_cur);
        rd_cur = null;
      end
    end

    // Pick the next burst, any ready one when reordering
    if (rd_cur == null) begin
      int pick = -1;
      foreach (rd_q[i]) begin
        if (rd_q[i].ready_at <= cycle && (pick < 0 || (reorder && tb_chance(40)))) begin
          pick = i;
        end
        if (!reorder) begin
          break;
        end
      end
      if (pick >= 0) begin
        rd_cur = rd_q[pick];
        rd_q.delete(pick);
      end
    end

    if (rd_cur != null && !tb_chance(r_gap_pct)) begin
      vif.rvalid <= 1'b1;
      vif.rid    <= rd_cur.id;
      vif.rdata  <= rd_cur.data[rd_cur.sent];
      vif.rresp  <= rd_cur.beat_resp[rd_cur.sent];
      vif.rlast  <= (rd_cur.sent == rd_cur.beats - 1);
    end else begin
      vif.rvalid <= 1'b0;
      vif.rdata  <= 64'($urandom);
      vif.rlast  <= 1'b0;
    end
  endfunction

  function void step_aw();
    if (vif.awvalid && vif.awready) begin
      lhs_axi_burst b = new();
      b.id    = vif.awid;
      b.addr  = vif.awaddr;
      b.beats = int'(vif.awlen) + 1;
      b.resp  = resp_for(vif.awaddr, 1'b0);
      aw_q.push_back(b);
    end
    vif.awready <= tb_chance(aw_ready_pct);
  endfunction

  function void step_w();
    if (vif.wvalid && vif.wready) begin
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
    end
    vif.wready <= tb_chance(w_ready_pct);

    // Complete a burst once its address and all its beats are here
    if (aw_q.size() > 0 && w_data.size() >= aw_q[0].beats) begin
      lhs_axi_burst b = aw_q.pop_front();
      for (int i = 0; i < b.beats; i++) begin
        logic [63:0] d = w_data.pop_front();
        logic [7:0]  s = w_strb.pop_front();
        bit          l = w_last.pop_front();
        logic [63:0] old;
        if (l != (i == b.beats - 1)) begin
          tb_error($sformatf("AXI wlast on beat %0d of a %0d-beat burst", i, b.beats));
        end
        b.data.push_back(d);
        b.strb.push_back(s);
        if (b.resp == AXI_RESP_OKAY) begin
          old = read64(b.addr + 32'(i * 8));
          for (int k = 0; k < 8; k++) begin
            if (s[k]) begin
              old[k*8+:8] = d[k*8+:8];
            end
          end
          write64(b.addr + 32'(i * 8), old);
        end
      end
      b.ready_at = cycle + tb_range(1, lat_max / 2 + 1);
      b_q.push_back(b);
      writes.push_back(b);
      last_write[b.addr] = b;
    end
  endfunction

  function void step_b();
    if (vif.bvalid && vif.bready) begin
      void'(b_q.pop_front());
    end
    if (b_q.size() > 0 && b_q[0].ready_at <= cycle && tb_chance(b_ready_pct)) begin
      vif.bvalid <= 1'b1;
      vif.bid    <= b_q[0].id;
      vif.bresp  <= b_q[0].resp;
    end else if (!(vif.bvalid && !vif.bready)) begin
      vif.bvalid <= 1'b0;
    end
  endfunction

endclass

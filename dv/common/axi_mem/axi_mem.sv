// =============================================================================
// axi_mem.sv
// AXI4 memory model with random timing and errors
// =============================================================================

`timescale 1ns / 1ps

module axi_mem #(
  parameter int unsigned ID_W   = 2,
  parameter int unsigned ADDR_W = 32
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // Write address
  input  logic [ID_W-1:0]   awid_i,
  input  logic [ADDR_W-1:0] awaddr_i,
  input  logic [7:0]        awlen_i,
  input  logic [2:0]        awsize_i,
  input  logic [1:0]        awburst_i,
  input  logic              awvalid_i,
  output logic              awready_o,

  // Write data
  input  logic [63:0]       wdata_i,
  input  logic [7:0]        wstrb_i,
  input  logic              wlast_i,
  input  logic              wvalid_i,
  output logic              wready_o,

  // Write response
  output logic [ID_W-1:0]   bid_o,
  output logic [1:0]        bresp_o,
  output logic              bvalid_o,
  input  logic              bready_i,

  // Read address
  input  logic [ID_W-1:0]   arid_i,
  input  logic [ADDR_W-1:0] araddr_i,
  input  logic [7:0]        arlen_i,
  input  logic [2:0]        arsize_i,
  input  logic [1:0]        arburst_i,
  input  logic              arvalid_i,
  output logic              arready_o,

  // Read data
  output logic [ID_W-1:0]   rid_o,
  output logic [63:0]       rdata_o,
  output logic [1:0]        rresp_o,
  output logic              rlast_o,
  output logic              rvalid_o,
  input  logic              rready_i
);

  import axi_mem_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Ready and valid chances per cycle, in percent
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct  = 70;
  int unsigned r_valid_pct  = 80;
  int unsigned b_valid_pct  = 70;

  // Cycles from an address to its first beat or response
  int unsigned lat_min = 2;
  int unsigned lat_max = 40;

  // Largest number of reads the manager may have outstanding, and whether
  // every outstanding read must carry its own ID
  int unsigned max_reads   = 4;
  bit          unique_ids  = 1'b1;

  rand_src rng = new(1);

  function automatic void set_seed(input int unsigned seed);
    rng = new(seed);
  endfunction

  // ===========================================================================
  // Error ranges
  // ===========================================================================

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
    bit              on_read;
    bit              on_write;
  } err_range_t;

  err_range_t err_ranges[$];

  // Beats whose byte address lies in lo .. hi - 1 get the response resp
  function automatic void add_error(input longint unsigned lo, input longint unsigned hi,
                                    input logic [1:0] resp, input bit on_read, input bit on_write);
    err_range_t range;
    range.lo       = lo;
    range.hi       = hi;
    range.resp     = resp;
    range.on_read  = on_read;
    range.on_write = on_write;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    err_ranges.delete();
  endfunction

  function automatic logic [1:0] resp_at(input longint unsigned addr, input bit is_write);
    foreach (err_ranges[i]) begin
      if ((addr >= err_ranges[i].lo) && (addr < err_ranges[i].hi) &&
          (is_write ? err_ranges[i].on_write : err_ranges[i].on_read)) begin
        return err_ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [63:0] mem [longint unsigned];

  function automatic logic [63:0] read_word(input longint unsigned addr);
    longint unsigned index;
    index = addr >> 3;
    if (mem.exists(index)) begin
      return mem[index];
    end
    return pattern(addr[31:0]);
  endfunction

  function automatic void write_word(input longint unsigned addr, input logic [63:0] data,
                                     input logic [7:0] strb);
    logic [63:0] word;
    word = read_word(addr);
    for (int b = 0; b < 8; b++) begin
      if (strb[b]) begin
        word[8*b +: 8] = data[8*b +: 8];
      end
    end
    mem[addr >> 3] = word;
  endfunction

  // ===========================================================================
  // Statistics and protocol checks
  // ===========================================================================

  int unsigned protocol_errors = 0;
  int unsigned reads_done      = 0;
  int unsigned writes_done     = 0;
  int unsigned most_reads      = 0;
  int unsigned interleaved     = 0;
  int unsigned out_of_order    = 0;
  longint unsigned now         = 0;

  function automatic void protocol_error(input string text);
    protocol_errors++;
    $error("axi_mem: %s", text);
  endfunction

  function automatic void check_burst(input string channel, input longint unsigned addr,
                                      input logic [7:0] len, input logic [2:0] size,
                                      input logic [1:0] burst);
    longint unsigned last;
    last = addr + 8 * (longint'(len) + 1) - 1;
    if (size != 3'd3) begin
      protocol_error($sformatf("%s size %0d", channel, size));
    end
    if (burst != 2'b01) begin
      protocol_error($sformatf("%s burst type %0d", channel, burst));
    end
    if (len > 8'd15) begin
      protocol_error($sformatf("%s length %0d", channel, len + 1));
    end
    if (addr[2:0] != 3'd0) begin
      protocol_error($sformatf("%s address %h not aligned", channel, addr));
    end
    if ((addr >> 12) != (last >> 12)) begin
      protocol_error($sformatf("%s burst %h + %0d beats crosses 4 KB", channel, addr, len + 1));
    end
  endfunction

  // ===========================================================================
  // Read channels
  // ===========================================================================

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    longint unsigned serial;
  } read_t;

  read_t           reads [longint unsigned];
  longint unsigned id_queue [int unsigned][$];
  longint unsigned read_serial;
  longint unsigned last_serial;
  bit              have_current;
  longint unsigned current;

  function automatic int unsigned reads_open();
    return reads.num();
  endfunction

  function automatic void read_reset();
    reads.delete();
    id_queue.delete();
    read_serial  = 0;
    last_serial  = 0;
    have_current = 1'b0;
  endfunction

  // One beat chosen among the heads of every ID whose latency has passed
  function automatic bit pick_read(output longint unsigned serial);
    longint unsigned ready_list[$];
    for (int unsigned id = 0; id < (1 << ID_W); id++) begin
      if (id_queue.exists(id) && (id_queue[id].size() != 0)) begin
        if (reads[id_queue[id][0]].due <= now) begin
          ready_list.push_back(id_queue[id][0]);
        end
      end
    end
    if (ready_list.size() == 0) begin
      return 1'b0;
    end
    serial = ready_list[rng.range(0, ready_list.size() - 1)];
    return 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
      read_reset();
    end else begin
      // Address
      if (arvalid_i && arready_o) begin
        read_t burst;
        check_burst("AR", longint'(araddr_i), arlen_i, arsize_i, arburst_i);
        if (unique_ids && id_queue.exists(int'(arid_i)) && (id_queue[int'(arid_i)].size() != 0)) begin
          protocol_error($sformatf("AR ID %0d reused while outstanding", arid_i));
        end
        burst.id     = arid_i;
        burst.addr   = longint'(araddr_i);
        burst.beats  = int'(arlen_i) + 1;
        burst.sent   = 0;
        burst.due    = now + rng.range(lat_min, lat_max);
        burst.serial = read_serial;
        reads[read_serial] = burst;
        id_queue[int'(arid_i)].push_back(read_serial);
        read_serial++;
        if (reads.num() > max_reads) begin
          protocol_error($sformatf("%0d reads outstanding", reads.num()));
        end
        if (reads.num() > most_reads) begin
          most_reads = reads.num();
        end
      end
      arready_o <= rng.chance(ar_ready_pct);

      // Data
      if (rvalid_o && !rready_i) begin
        // Held until taken
      end else begin
        longint unsigned serial;
        if (rvalid_o) begin
          read_t burst;
          burst = reads[current];
          burst.sent++;
          if (burst.sent == burst.beats) begin
            void'(id_queue[int'(burst.id)].pop_front());
            reads.delete(current);
            reads_done++;
          end else begin
            reads[current] = burst;
          end
        end
        if (rng.chance(r_valid_pct) && pick_read(serial)) begin
          read_t burst;
          longint unsigned addr;
          burst = reads[serial];
          addr  = burst.addr + 8 * longint'(burst.sent);
          if (have_current && (serial != current) && reads.exists(current)) begin
            interleaved++;
          end
          if ((burst.sent == 0) && (serial < last_serial)) begin
            out_of_order++;
          end
          if (burst.sent == 0) begin
            last_serial = serial;
          end
          have_current = 1'b1;
          current      = serial;
          rvalid_o     <= 1'b1;
          rid_o        <= burst.id;
          rdata_o      <= read_word(addr);
          rresp_o      <= resp_at(addr, 1'b0);
          rlast_o      <= (burst.sent + 1 == burst.beats);
        end else begin
          rvalid_o <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     beats;
  } write_addr_t;

  typedef struct {
    logic [63:0] data[$];
    logic [7:0]  strb[$];
  } write_data_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned due;
  } write_resp_t;

  write_addr_t aw_queue[$];
  write_data_t w_done[$];
  write_data_t w_open;
  write_resp_t b_queue[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      aw_queue.delete();
      w_done.delete();
      w_open.data.delete();
      w_open.strb.delete();
      b_queue.delete();
    end else begin
      now++;

      if (awvalid_i && awready_o) begin
        write_addr_t aw;
        check_burst("AW", longint'(awaddr_i), awlen_i, awsize_i, awburst_i);
        aw.id    = awid_i;
        aw.addr  = longint'(awaddr_i);
        aw.beats = int'(awlen_i) + 1;
        aw_queue.push_back(aw);
      end
      awready_o <= rng.chance(aw_ready_pct);

      if (wvalid_i && wready_o) begin
        w_open.data.push_back(wdata_i);
        w_open.strb.push_back(wstrb_i);
        if (wlast_i) begin
          w_done.push_back(w_open);
          w_open.data.delete();
          w_open.strb.delete();
        end
      end
      wready_o <= rng.chance(w_ready_pct);

      // A burst is written once its address and its last beat have arrived
      if ((aw_queue.size() != 0) && (w_done.size() != 0)) begin
        write_addr_t aw;
        write_data_t wd;
        write_resp_t b;
        aw = aw_queue.pop_front();
        wd = w_done.pop_front();
        if (wd.data.size() != aw.beats) begin
          protocol_error($sformatf("W burst of %0d beats for AW of %0d", wd.data.size(), aw.beats));
        end
        b.resp = 2'b00;
        for (int i = 0; i < wd.data.size(); i++) begin
          if (resp_at(aw.addr + 8 * i, 1'b1) != 2'b00) begin
            b.resp = resp_at(aw.addr + 8 * i, 1'b1);
          end
        end
        if (b.resp == 2'b00) begin
          for (int i = 0; i < wd.data.size(); i++) begin
            write_word(aw.addr + 8 * i, wd.data[i], wd.strb[i]);
          end
        end
        b.id  = aw.id;
        b.due = now + rng.range(lat_min, lat_max);
        b_queue.push_back(b);
      end

      if (bvalid_o && !bready_i) begin
        // Held until taken
      end else begin
        if (bvalid_o) begin
          void'(b_queue.pop_front());
          writes_done++;
        end
        if ((b_queue.size() != 0) && (b_queue[0].due <= now) && rng.chance(b_valid_pct)) begin
          bvalid_o <= 1'b1;
          bid_o    <= b_queue[0].id;
          bresp_o  <= b_queue[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule

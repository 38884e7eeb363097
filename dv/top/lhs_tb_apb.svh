// =============================================================================
// lhs_tb_apb.svh
// APB4 driver
// =============================================================================

class lhs_apb_driver;

  virtual lhs_apb_if vif;
  bit                busy;
  int unsigned       idle_max;
  int unsigned       accesses;

  function new(virtual lhs_apb_if vif);
    this.vif      = vif;
    this.idle_max = 2;
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.pprot   <= 3'b000;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
  endfunction

  // One access. The first setup cycle is the next clock edge, so a caller
  // that is already at an edge starts an access in the following cycle.
  // aborted is set when the central reset cuts the access short.
  task access(input  logic [APB_ADDR_W-1:0] addr,
              input  bit                    write,
              input  logic [31:0]           wdata,
              output logic [31:0]           rdata,
              output bit                    err,
              output bit                    aborted);
    int unsigned waited;
    int unsigned waits_exp;
    while (busy) begin
      @(posedge vif.clk_i);
    end
    busy    = 1'b1;
    aborted = 1'b0;
    err     = 1'b0;
    rdata   = '0;

    // Setup
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'($urandom);
    vif.pstrb   <= write ? 4'hf : 4'h0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk_i);

    // REG-2: a transfer whose setup cycle is the first cycle after rst_ni
    // rises executes at the third rising edge after it, one edge later than
    // REG-1 alone gives.
    waits_exp = (vif.rst_q === 1'b0 && vif.rst_ni === 1'b1) ? 2 : 1;

    // Access
    vif.penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) begin
        aborted = 1'b1;
        break;
      end
      if (vif.pready) begin
        rdata = vif.prdata;
        err   = vif.pslverr;
        tb_check(waited == waits_exp, $sformatf("REG-1, REG-2: access to 0x%03h took %0d wait states, expected %0d",
                                                addr, waited, waits_exp));
        break;
      end
      waited++;
      if (waited > 1000) begin
        tb_error($sformatf("APB access to 0x%03h never answered", addr));
        aborted = 1'b1;
        break;
      end
    end
    idle();
    accesses++;
    busy = 1'b0;
  endtask

  task write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    bit          aborted;
    access(addr, 1'b1, data, unused, err, aborted);
    if (aborted) begin
      err = 1'b1;
    end
  endtask

  task read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data, output bit err);
    bit aborted;
    access(addr, 1'b0, '0, data, err, aborted);
    if (aborted) begin
      err = 1'b1;
    end
  endtask

  // Write that must succeed
  task wr(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, err);
    tb_check(!err, $sformatf("APB write 0x%08h to 0x%03h answered with PSLVERR", data, addr));
  endtask

  // Read that must succeed
  task rd(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    tb_check(!err, $sformatf("APB read of 0x%03h answered with PSLVERR", addr));
    if ($isunknown(data)) begin
      tb_error($sformatf("APB read of 0x%03h returned unknown bits %h", addr, data));
    end
  endtask

endclass

// =============================================================================
// lhs_tb_tap.svh
// IEEE 1149.1 TAP driver
// =============================================================================

class lhs_tap_driver;

  virtual lhs_tap_if vif;

  function new(virtual lhs_tap_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.trst_n <= 1'b1;
    vif.tms    <= 1'b1;
    vif.tdi    <= 1'b0;
  endfunction

  // Drive on the falling edge, so the TAP samples a settled value
  task clock(input bit tms, input bit tdi, output bit tdo);
    @(negedge vif.tck_i);
    vif.tms <= tms;
    vif.tdi <= tdi;
    @(posedge vif.tck_i);
    tdo = vif.tdo;
  endtask

  task tms_step(input bit tms);
    bit unused;
    clock(tms, 1'b0, unused);
  endtask

  task trst_pulse();
    @(negedge vif.tck_i);
    vif.trst_n <= 1'b0;
    repeat (3) @(negedge vif.tck_i);
    vif.trst_n <= 1'b1;
  endtask

  // Five TMS-high clocks reach Test-Logic-Reset from any state
  task tlr();
    repeat (5) tms_step(1'b1);
  endtask

  // Test-Logic-Reset or Run-Test/Idle to Run-Test/Idle
  task to_idle();
    tms_step(1'b0);
  endtask

  // From Run-Test/Idle through Shift, back to Run-Test/Idle. Bit 0 goes first.
  task shift(input bit is_ir, input int unsigned len, input logic [255:0] din,
             output logic [255:0] dout, output bit en_ok);
    bit tdo;
    en_ok = 1'b1;
    dout  = '0;
    tms_step(1'b1);
    if (is_ir) begin
      tms_step(1'b1);
    end
    tms_step(1'b0);
    tms_step(1'b0);
    for (int i = 0; i < len; i++) begin
      @(negedge vif.tck_i);
      vif.tms <= (i == len - 1);
      vif.tdi <= din[i];
      @(posedge vif.tck_i);
      if (vif.tdo_en !== 1'b1) begin
        en_ok = 1'b0;
      end
      tdo     = vif.tdo;
      dout[i] = tdo;
    end
    tms_step(1'b1);
    tms_step(1'b0);
  endtask

endclass

// ===========================================================================
// Remote bitbang link
// ===========================================================================

// A test asks the testbench top for a loopback port, starts OpenOCD on it
// and then hands TCK, TMS, TDI and TRST over to the debugger until it quits.
// The server lives in tb.sv, so the DPI-C functions stay out of this package.
class lhs_rbb_link;
  static bit open_req;
  static bit listening;
  static int port;
  static bit serve_req;
  static bit done;
  static bit connected;
  static int commands;
endclass

// =============================================================================
// sess_eng_if.sv
// Engine end of one link in the session testbench
// =============================================================================

interface sess_eng_if (
  input logic clk
);
  import lhs_pkg::*;

  logic     rst_n;
  logic     dn_valid;
  lhs_msg_t dn_msg;
  logic     dn_ready;
  logic     dn_up;
  logic     up_valid;
  lhs_msg_t up_msg;
  logic     up_ready;
  logic     up_up;

endinterface

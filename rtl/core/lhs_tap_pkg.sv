// =============================================================================
// lhs_tap_pkg.sv
// TAP controller states and instruction codes
// =============================================================================

package lhs_tap_pkg;

  localparam int unsigned IR_W = 5;
  localparam int unsigned REG_DR_W = 45;

  // Version 1, part number 0x4C48, manufacturer field left for the integrator
  localparam logic [31:0] IDCODE_DEFAULT = 32'h14C4_8001;

  // Capture-IR value, with the two least significant bits fixed at 01
  localparam logic [IR_W-1:0] IR_CAPTURE = 5'b00001;

  typedef enum logic [IR_W-1:0] {
    IR_IDCODE     = 5'h01,
    IR_REG_ACCESS = 5'h08,
    IR_SIB_SELECT = 5'h09,
    IR_BYPASS     = 5'h1F
  } tap_ir_e;

  typedef enum logic [3:0] {
    TAP_RESET      = 4'hF,
    TAP_IDLE       = 4'hC,
    TAP_SELECT_DR  = 4'h7,
    TAP_CAPTURE_DR = 4'h6,
    TAP_SHIFT_DR   = 4'h2,
    TAP_EXIT1_DR   = 4'h1,
    TAP_PAUSE_DR   = 4'h3,
    TAP_EXIT2_DR   = 4'h0,
    TAP_UPDATE_DR  = 4'h5,
    TAP_SELECT_IR  = 4'h4,
    TAP_CAPTURE_IR = 4'hE,
    TAP_SHIFT_IR   = 4'hA,
    TAP_EXIT1_IR   = 4'h9,
    TAP_PAUSE_IR   = 4'hB,
    TAP_EXIT2_IR   = 4'h8,
    TAP_UPDATE_IR  = 4'hD
  } tap_state_e;

  // Register access data register, shifted least significant bit first
  typedef struct packed {
    logic        write;
    logic [11:0] addr;
    logic [31:0] data;
  } tap_reg_dr_t;

  // Result of a register access, returned through the crossing
  typedef struct packed {
    logic        error;
    logic [31:0] data;
  } tap_resp_t;

endpackage

// idl_jtag_pkg: encodings and register layouts of the JTAG TAP (idl_jtag_tap) and the
// debug-access port (idl_dap, idl_dap_regs). Every name here is defined in doc/jtag.rst.
package idl_jtag_pkg;
  import idl_pkg::*;

  // The constant tables below are kept column-aligned for reading; the formatter would
  // collapse the alignment.
  // verilog_format: off

  // ---------------------------------------------------------------------------------------
  // TAP controller states, IEEE 1149.1, with the standard's example 4-bit encoding
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TAP_EXIT2_DR   = 4'h0,
    TAP_EXIT1_DR   = 4'h1,
    TAP_SHIFT_DR   = 4'h2,
    TAP_PAUSE_DR   = 4'h3,
    TAP_SELECT_IR  = 4'h4,
    TAP_UPDATE_DR  = 4'h5,
    TAP_CAPTURE_DR = 4'h6,
    TAP_SELECT_DR  = 4'h7,
    TAP_EXIT2_IR   = 4'h8,
    TAP_EXIT1_IR   = 4'h9,
    TAP_SHIFT_IR   = 4'hA,
    TAP_PAUSE_IR   = 4'hB,
    TAP_IDLE       = 4'hC,  // Run-Test/Idle
    TAP_UPDATE_IR  = 4'hD,
    TAP_CAPTURE_IR = 4'hE,
    TAP_RESET      = 4'hF   // Test-Logic-Reset
  } tap_state_e;

  // ---------------------------------------------------------------------------------------
  // Instruction register
  // ---------------------------------------------------------------------------------------
  localparam int unsigned     IR_W       = 5;
  localparam logic [IR_W-1:0] IR_CAPTURE = 5'b00001;  // Capture-IR value (low bits 01)
  localparam logic [IR_W-1:0] IR_IDCODE  = 5'b00001;
  localparam logic [IR_W-1:0] IR_DPCSR   = 5'b10000;
  localparam logic [IR_W-1:0] IR_DPACC   = 5'b10001;
  // verilator lint_off UNUSEDPARAM
  localparam logic [IR_W-1:0] IR_BYPASS  = 5'b11111;  // documented; decoded as the default
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------------------------------
  // IDCODE (JEDEC layout); the manufacturer field is a placeholder set by the integrator
  // ---------------------------------------------------------------------------------------
  localparam int unsigned          IDCODE_W              = 32;
  localparam int unsigned          IDCODE_MANUF_LSB      = 1;
  localparam int unsigned          IDCODE_MANUF_W        = 11;
  localparam logic [IDCODE_W-1:0]  IDCODE_DEFAULT        = 32'h11D7_5001;
  localparam logic [IDCODE_MANUF_W-1:0] IDCODE_MANUF_RESERVED = 11'h07F;

  // ---------------------------------------------------------------------------------------
  // DPACC data register: {data, addr, op} shifted in, {data, addr, status} captured
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DP_OP_W     = 3;
  localparam int unsigned DP_ADDR_W   = APB_ADDR_W - 2;  // word address, byte address [16:2]
  localparam int unsigned DP_DATA_W   = REG_DATA_W;
  localparam int unsigned DPACC_W     = DP_OP_W + DP_ADDR_W + DP_DATA_W;  // 50
  localparam int unsigned DPACC_OP    = 0;                       // lsb of op / status
  localparam int unsigned DPACC_ADDR  = DPACC_OP + DP_OP_W;      // lsb of addr (3)
  localparam int unsigned DPACC_DATA  = DPACC_ADDR + DP_ADDR_W;  // lsb of data (18)

  // verilator lint_off UNUSEDPARAM
  localparam logic [DP_OP_W-1:0] DP_OP_NOP   = 3'b000;  // documented; every other code acts so
  // verilator lint_on UNUSEDPARAM
  // No operation code equals a status code, so an Update-DR of a scan that shifted too few
  // bits (the captured status still in [2:0]) starts nothing.
  localparam logic [DP_OP_W-1:0] DP_OP_READ  = 3'b101;
  localparam logic [DP_OP_W-1:0] DP_OP_WRITE = 3'b110;

  localparam logic [DP_OP_W-1:0] DP_ST_OK    = 3'b001;  // one-hot: 000 and 111 never read
  localparam logic [DP_OP_W-1:0] DP_ST_BUSY  = 3'b010;
  localparam logic [DP_OP_W-1:0] DP_ST_ERROR = 3'b100;

  // Cause of an operation's failure: response payload of the crossing, DPCSR.ERRCAUSE.
  localparam int unsigned DP_CAUSE_W = 2;
  typedef enum logic [DP_CAUSE_W-1:0] {
    DP_CAUSE_NONE    = 2'd0,
    DP_CAUSE_BUSERR  = 2'd1,  // PSLVERR: unmapped frame or offset, bridge time-out
    DP_CAUSE_REFUSED = 2'd2,  // DAP_CTRL.EN was 0: no access made
    DP_CAUSE_LOCKED  = 2'd3   // not allowed at the authentication level: no access made
  } dp_cause_e;

  // ---------------------------------------------------------------------------------------
  // DPCSR data register
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DPCSR_W         = 8;
  localparam int unsigned CSR_ERRCLR      = 0;  // shifted in: clear the sticky error
  localparam int unsigned CSR_STICKYERR   = 0;  // captured: sticky error
  localparam int unsigned CSR_PWRUPREQ    = 1;  // both: power-up request
  localparam int unsigned CSR_PWRUPACK    = 2;  // captured: power-up acknowledge
  localparam int unsigned CSR_BUSY        = 3;  // captured: operation in progress
  localparam int unsigned CSR_ERRCAUSE    = 4;  // captured: lsb of the error cause [5:4]

  // verilog_format: on

endpackage

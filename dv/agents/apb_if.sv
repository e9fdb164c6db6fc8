// apb_if: APB4 bus between the testbench requester (apb_bfm) and the Idyll-DTS APB4 slave.
// Widths follow idl_pkg: 17-bit byte address (32 frames of 4 KiB), 32-bit data, 4 strobes.
// Setup phase: psel high, penable low, one pclk cycle. Access phase: psel and penable high
// until the slave raises pready; prdata and pslverr are valid in the pready cycle.
interface apb_if (
  input logic pclk,    // APB clock (the subsystem's system clock)
  input logic presetn  // APB reset, active low
);
  import idl_pkg::*;

  logic                  psel;     // slave selected
  logic                  penable;  // access phase
  logic                  pwrite;   // write transfer
  logic [APB_ADDR_W-1:0] paddr;    // byte address
  logic [REG_DATA_W-1:0] pwdata;   // write data
  logic [REG_STRB_W-1:0] pstrb;    // write byte strobes
  logic [2:0]            pprot;    // protection type
  logic [REG_DATA_W-1:0] prdata;   // read data
  logic                  pready;   // slave ready, ends the access phase
  logic                  pslverr;  // error response, valid with pready

  modport requester(
    input pclk,
    input presetn,
    output psel,
    output penable,
    output pwrite,
    output paddr,
    output pwdata,
    output pstrb,
    output pprot,
    input prdata,
    input pready,
    input pslverr
  );
  modport completer(
    input pclk,
    input presetn,
    input psel,
    input penable,
    input pwrite,
    input paddr,
    input pwdata,
    input pstrb,
    input pprot,
    output prdata,
    output pready,
    output pslverr
  );
endinterface

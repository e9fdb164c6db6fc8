// jtag_if: the five JTAG pins between the testbench debugger (jtag_bfm) and the Idyll-DTS TAP.
// The debugger drives TCK, TMS, TDI and TRST* (active low); the TAP drives TDO from a register
// on the falling edge of TCK and its output enable TDO_OE (high only in Shift-DR and Shift-IR).
// The debugger changes TMS and TDI while TCK is low and samples TDO on the rising edge.
interface jtag_if;
  logic tck;     // test clock, driven by the debugger
  logic tms;     // test mode select, sampled by the TAP on the rising edge
  logic tdi;     // test data in, sampled by the TAP on the rising edge
  logic trst_n;  // test reset, asynchronous, active low
  logic tdo;     // test data out, launched by the TAP on the falling edge
  logic tdo_oe;  // test data out enable

  modport debugger(output tck, output tms, output tdi, output trst_n, input tdo, input tdo_oe);
  modport target(input tck, input tms, input tdi, input trst_n, output tdo, output tdo_oe);
endinterface

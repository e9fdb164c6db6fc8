// idl_pwr_tp: trace-port slice of the power and clock controller (doc/pwr.rst, Clock-gate
//   map; doc/tport.rst, Power). One clock: tp_clk_i.
// Function: the port's root gate, closed while the subsystem is stopped.
// Latency: the gate closes and opens 2 to 3 tp_clk_i edges after the stop decision changes in
//   the trace domain (after the trace root gate).
// Handshakes: none; nothing is returned (the port drained before the stop decision, and its
//   idle gate behind this one keeps its own state).
// Crossings: sys_stop_i (trace register) enters an idl_sync_2ff at this module's port, on
//   the ungated port clock.
// State: none besides the synchronizer.
module idl_pwr_tp (
  // port clock and reset, DFT
  input  logic tp_clk_i,    // port clock
  input  logic tp_rst_ni,   // port domain reset
  input  logic scan_en_i,   // DFT: gate open
  // from the trace domain (register there, async here)
  input  logic sys_stop_i,  // subsystem stop decided
  // gated clock
  output logic tp_rgclk_o   // port root-gated clock
);

  logic tp_stop_s;  // stop in the port domain

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_tp_stop (
    .clk_i (tp_clk_i),
    .rst_ni(tp_rst_ni),
    .d_i   (sys_stop_i),
    .q_o   (tp_stop_s)
  );

  idl_pwr_rgate u_cg_tp (
    .clk_i    (tp_clk_i),
    .rst_ni   (tp_rst_ni),
    .scan_en_i(scan_en_i),
    .stop_i   (tp_stop_s),
    .clk_o    (tp_rgclk_o)
  );

endmodule

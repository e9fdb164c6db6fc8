// tb_ctrl_if: testbench control of tb_dts seen by the classes: the reset the test drives,
// the system and trace clocks to wait on, the watchdog's cycle count and the trace-cycle
// counts.
interface tb_ctrl_if (
  input logic sys_clk,    // system clock (APB)
  input logic trace_clk   // trace clock (funnel, sink)
);
  logic        rst_n;      // reset into the DUT, driven by the test
  longint      sys_cycles; // system cycles since time 0, counted by tb_dts
  longint      trace_cycles;  // trace cycles since reset was released (0 in reset)
  longint      trace_gcycles; // the same, of the subsystem's gated trace clock (time base)
endinterface

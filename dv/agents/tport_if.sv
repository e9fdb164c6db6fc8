// tport_if: the trace port's pins (doc/tport.rst, Pin mapping and bit order) into the capture
// agent through a virtual interface. Sixteen data pins (the largest TP_MAX_W): the bench
// ties the pins at and above its TP_MAX_W to 0. has_words is a bench hook: high for a port
// cycle when the replicator's port output offered a word at every trace edge since the
// previous port cycle (the funnel had words for the port).
interface tport_if (
  input logic clk  // tp_clk (TRACECLKIN), free running
);
  logic [15:0] data_rise;  // tp_data_rise_o
  logic [15:0] data_fall;  // tp_data_fall_o
  logic        ctl_rise;   // tp_ctl_rise_o
  logic        ctl_fall;   // tp_ctl_fall_o
  logic        clk_en;     // tp_clk_en_o
  logic        has_words;  // bench hook, see above
endinterface

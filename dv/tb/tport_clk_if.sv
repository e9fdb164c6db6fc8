// tport_clk_if: the trace port's clock controls and probes of tb_dts for the tport tests of
// dv/tests/tport_vt_tests.svh. hold is driven by a test: while it is 1 the bench's tp_clk
// (TRACECLKIN) stops low after its current high phase, as an SoC clock controller stops the
// port clock (doc/integration.rst, Trace port); 0 lets it run. rgclk and gclk are the port's
// root-gated and idle-gated clocks, tp_rgclk and tp_gclk of doc/pwr.rst (Clock-gate map),
// connected by tb_dts to the gate outputs that page names; the tests count their edges.
interface tport_clk_if;
  logic hold;   // test: stop tp_clk (1) or let it run (0)
  logic rgclk;  // tp_rgclk: tp_clk_i after the root gate
  logic gclk;   // tp_gclk: tp_rgclk after the idle gate
endinterface

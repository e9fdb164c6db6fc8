// bind_bus_rate: instantiates the bus trace path's rate monitor in tb_dts (compilation-unit
// scope; compile after dv/bus/bus_rate_mon.sv).

bind tb_dts bus_rate_mon #(
  .NT(NUM_TAPS)
) u_bus_rate_mon (
  .sys_clk  (sys_clk),
  .trace_clk(trace_clk)
);

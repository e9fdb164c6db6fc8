// tport_vt_tests.svh: further tb_dts tests of the trace port (the trigger unit's trigger,
// the three replicator outputs with their own filters, other sync periods, a subsystem
// quiesce while the port drains, tp_clk stopped, the port's filter written while the cores
// trace, tp_clk held low from power-up), included in tb_dts after
// tport_tests.svh. make_test_tport_vt returns the test named by +TEST, or null when the
// name is not one of them. Each test gets the capture agent (tport_cap), the bench's
// TP_MAX_W and the port's clock controls and probes (tpclk, dv/tb/tport_clk_if.sv).
function automatic dts_test#(RW) make_test_tport_vt(string name);
  test_tport_trigunit #(RW) t_trigunit;
  test_tport_filters #(RW) t_filters;
  test_tport_syncper #(RW) t_syncper;
  test_tport_quiesce #(RW) t_quiesce;
  test_tport_clkstop #(RW) t_clkstop;
  test_tport_refilt #(RW) t_refilt;
  test_tport_noclk #(RW) t_noclk;
  case (name)
    "tport_trigunit": begin
      t_trigunit = new(env, name, tport_cap, TP_MAX_W, tpclk);
      return t_trigunit;
    end
    "tport_filters": begin
      t_filters = new(env, name, tport_cap, TP_MAX_W, tpclk);
      return t_filters;
    end
    "tport_syncper": begin
      t_syncper = new(env, name, tport_cap, TP_MAX_W, tpclk);
      return t_syncper;
    end
    "tport_quiesce": begin
      t_quiesce = new(env, name, tport_cap, TP_MAX_W, tpclk);
      return t_quiesce;
    end
    "tport_clkstop": begin
      t_clkstop = new(env, name, tport_cap, TP_MAX_W, tpclk);
      return t_clkstop;
    end
    "tport_refilt": begin
      t_refilt = new(env, name, tport_cap, TP_MAX_W, tpclk);
      return t_refilt;
    end
    "tport_noclk": begin
      // tp_clk held low from power-up: make_test runs before the clock's first edge.
      tpclk.hold = 1'b1;
      t_noclk = new(env, name, tport_cap, TP_MAX_W, tpclk);
      return t_noclk;
    end
    default: return null;
  endcase
endfunction

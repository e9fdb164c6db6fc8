// bus_tests.svh: the tb_dts tests of the bus trace (bus trace encoders, outstanding trackers), included in tb_dts.
// make_test_bus returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_bus(string name);
  test_bus_modes #(RW) t_modes;
  test_bus_mchg #(RW) t_mchg;
  test_bus_forced #(RW) t_forced;
  test_bus_full #(RW) t_full;
  test_bus_orphan #(RW) t_orphan;
  test_bus_early #(RW) t_early;
  test_bus_preen #(RW) t_preen;
  test_bus_ovf #(RW) t_ovf;
  test_bus_reset #(RW) t_reset;
  test_bus_itrace #(RW) t_itrace;
  test_bus_noovf #(RW) t_noovf;
  case (name)
    "bus_modes": begin
      t_modes = new(env, name);
      return t_modes;
    end
    "bus_mchg": begin
      t_mchg = new(env, name);
      return t_mchg;
    end
    "bus_forced": begin
      t_forced = new(env, name);
      return t_forced;
    end
    "bus_full": begin
      t_full = new(env, name);
      return t_full;
    end
    "bus_early": begin
      t_early = new(env, name);
      return t_early;
    end
    "bus_preen": begin
      t_preen = new(env, name);
      return t_preen;
    end
    "bus_orphan": begin
      t_orphan = new(env, name);
      return t_orphan;
    end
    "bus_ovf": begin
      t_ovf = new(env, name);
      return t_ovf;
    end
    "bus_reset": begin
      t_reset = new(env, name);
      return t_reset;
    end
    "bus_itrace": begin
      t_itrace = new(env, name);
      return t_itrace;
    end
    "bus_noovf": begin
      t_noovf = new(env, name);
      return t_noovf;
    end
    default: return null;
  endcase
endfunction

// pmu_tests.svh: the tb_dts tests of the performance monitors (frame 24 + j), included in
// tb_dts. make_test_pmu returns the test named by +TEST, or null when the name is not one of
// them. The hooks of test_pmu_hooks are served by tb_pmu_hooks (dv/tb/tb_pmu_hooks.sv).
function automatic dts_test#(RW) make_test_pmu(string name);
  test_pmu_count #(RW) t_count;
  test_pmu_hist #(RW) t_hist;
  test_pmu_peak #(RW) t_peak;
  test_pmu_ovf #(RW) t_ovf;
  test_pmu_trig #(RW) t_trig;
  test_pmu_reset #(RW) t_reset;
  case (name)
    "pmu_count": begin
      t_count = new(env, name);
      return t_count;
    end
    "pmu_hist": begin
      t_hist = new(env, name);
      return t_hist;
    end
    "pmu_peak": begin
      t_peak = new(env, name);
      return t_peak;
    end
    "pmu_ovf": begin
      t_ovf = new(env, name);
      return t_ovf;
    end
    "pmu_trig": begin
      t_trig = new(env, name);
      return t_trig;
    end
    "pmu_reset": begin
      t_reset = new(env, name);
      return t_reset;
    end
    default: return null;
  endcase
endfunction

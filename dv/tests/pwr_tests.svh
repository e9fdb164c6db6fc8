// pwr_tests.svh: the tb_dts tests of the power and clock controller, included in tb_dts.
// make_test_pwr returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_pwr(string name);
  test_pwr_regs #(RW) t_regs;
  test_pwr_core #(RW) t_core;
  test_pwr_latency #(RW) t_latency;
  case (name)
    "pwr_regs": begin
      t_regs = new(env, name);
      return t_regs;
    end
    "pwr_core": begin
      t_core = new(env, name);
      return t_core;
    end
    "pwr_latency": begin
      t_latency = new(env, name);
      return t_latency;
    end
    default: return null;
  endcase
endfunction

// pwr_tests.svh: the tb_dts tests of the power and clock controller, included in tb_dts.
// make_test_pwr returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_pwr(string name);
  test_pwr_regs #(RW) t_regs;
  test_pwr_core #(RW) t_core;
  test_pwr_latency #(RW) t_latency;
  test_pwr_idle #(RW) t_idle;
  test_pwr_cg #(RW) t_cg;
  test_pwr_timeout #(RW) t_timeout;
  test_pwr_reset #(RW) t_reset;
  test_pwr_bp #(RW) t_bp;
  test_pwr_halt #(RW) t_halt;
  test_pwr_race #(RW) t_race;
  test_pwr_pwrup #(RW) t_pwrup;
  test_pwr_sysq #(RW) t_sysq;
  test_pwr_tsexit #(RW) t_tsexit;
  test_pwr_reflush #(RW) t_reflush;
  test_pwr_srcoff #(RW) t_srcoff;
  test_pwr_srcfull #(RW) t_srcfull;
  test_pwr_coreonly #(RW) t_coreonly;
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
    "pwr_idle": begin
      t_idle = new(env, name);
      return t_idle;
    end
    "pwr_cg": begin
      t_cg = new(env, name);
      return t_cg;
    end
    "pwr_timeout": begin
      t_timeout = new(env, name);
      return t_timeout;
    end
    "pwr_pwrup": begin
      t_pwrup = new(env, name);
      return t_pwrup;
    end
    "pwr_reset": begin
      t_reset = new(env, name);
      return t_reset;
    end
    "pwr_bp": begin
      t_bp = new(env, name);
      return t_bp;
    end
    "pwr_halt": begin
      t_halt = new(env, name);
      return t_halt;
    end
    "pwr_race": begin
      t_race = new(env, name);
      return t_race;
    end
    "pwr_sysq": begin
      t_sysq = new(env, name);
      return t_sysq;
    end
    "pwr_tsexit": begin
      t_tsexit = new(env, name);
      return t_tsexit;
    end
    "pwr_reflush": begin
      t_reflush = new(env, name);
      return t_reflush;
    end
    "pwr_srcoff": begin
      t_srcoff = new(env, name);
      return t_srcoff;
    end
    "pwr_srcfull": begin
      t_srcfull = new(env, name);
      return t_srcfull;
    end
    "pwr_coreonly": begin
      t_coreonly = new(env, name);
      return t_coreonly;
    end
    default: return null;
  endcase
endfunction

// auth_tests.svh: the tb_dts tests of the debug authentication and the SoC debug enables,
// included in tb_dts. make_test_auth returns the test named by +TEST, or null when the name
// is not one of them; each test gets the SoC's authentication ports (auth_soc, tb_dts). The
// tests that run with authentication required set the strap here, before the first reset.
function automatic dts_test#(RW) make_test_auth(string name);
  test_auth_base #(RW)    t;
  test_auth_lock #(RW)    t_lock;
  test_auth_unlock #(RW)  t_unlock;
  test_auth_random #(RW)  t_random;
  test_auth_lockout #(RW) t_lockout;
  test_auth_relock #(RW)  t_relock;
  test_auth_keyscan #(RW) t_keyscan;
  test_auth_dbgen #(RW)   t_dbgen;
  test_auth_niden #(RW)   t_niden;
  test_auth_sat #(RW)     t_sat;
  test_auth_lkend #(RW)   t_lkend;
  test_auth_nimon #(RW)   t_nimon;
  test_auth_nibus #(RW)   t_nibus;
  test_auth_nishort #(RW) t_nishort;
  test_auth_nireset #(RW) t_nireset;
  test_auth_dbgstep #(RW) t_dbgstep;
  test_auth_niovf #(RW)   t_niovf;
  t = null;
  if (name == "auth_nimon") begin
    t_nimon = new(env, name);
    t_nimon.connect_auth(auth_soc);
    return t_nimon;
  end
  if (name == "auth_nibus") begin
    t_nibus = new(env, name);
    t_nibus.connect_auth(auth_soc);
    return t_nibus;
  end
  if (name == "auth_niovf") begin
    t_niovf = new(env, name);
    t_niovf.connect_auth(auth_soc);
    return t_niovf;
  end
  if (name == "auth_nishort") begin
    t_nishort = new(env, name);
    t_nishort.connect_auth(auth_soc);
    return t_nishort;
  end
  if (name == "auth_nireset") begin
    // The pin low from before the first reset.
    t_nireset = new(env, name);
    t_nireset.connect_auth(auth_soc);
    auth_soc.niden = 1'b0;
    return t_nireset;
  end
  if (name == "auth_dbgstep") begin
    t_dbgstep = new(env, name);
    t_dbgstep.connect(trig_tap_vif, ctl, trig_irq_if);
    t_dbgstep.connect_auth(auth_soc);
    return t_dbgstep;
  end
  if (name == "auth_niden") begin
    t_niden = new(env, name);
    t_niden.connect_auth(auth_soc);
    return t_niden;
  end
  if (name == "auth_dbgen") begin
    // The invasive gate, authentication not required: the cross-trigger tests' base.
    t_dbgen = new(env, name);
    t_dbgen.connect(trig_tap_vif, ctl, trig_irq_if);
    t_dbgen.connect_auth(auth_soc);
    return t_dbgen;
  end
  case (name)
    "auth_lock": begin
      t_lock = new(env, name);
      t = t_lock;
    end
    "auth_unlock": begin
      t_unlock = new(env, name);
      t = t_unlock;
    end
    "auth_random": begin
      t_random = new(env, name);
      t = t_random;
    end
    "auth_lockout": begin
      t_lockout = new(env, name);
      t = t_lockout;
    end
    "auth_relock": begin
      t_relock = new(env, name);
      t = t_relock;
    end
    "auth_keyscan": begin
      t_keyscan = new(env, name);
      t = t_keyscan;
    end
    "auth_sat": begin
      t_sat = new(env, name);
      t = t_sat;
    end
    "auth_lkend": begin
      t_lkend = new(env, name);
      t = t_lkend;
    end
    default: t = null;
  endcase
  if (t != null) begin
    t.connect(auth_soc);
    auth_soc.required = 1'b1;
  end
  return t;
endfunction

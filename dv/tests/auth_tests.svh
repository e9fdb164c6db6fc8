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
  t = null;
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
    default: t = null;
  endcase
  if (t != null) begin
    t.connect(auth_soc);
    auth_soc.required = 1'b1;
  end
  return t;
endfunction

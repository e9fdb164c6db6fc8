// ctm_tests.svh: the tb_dts tests of the cross-trigger matrix and run control, included in tb_dts.
// make_test_ctm returns the test named by +TEST, or null when the name is not one of them.
// The tests use the trigger tests' tap drivers and interrupt pin (trig_tap_vif, trig_irq_if),
// handed to each test here, the core models of the environment (env.rc) and the pulse counts
// into the trigger unit (test_ctm_hooks, served by tb_ctm_hooks).
function automatic dts_test#(RW) make_test_ctm(string name);
  test_ctm_base #(RW)    t;
  test_ctm_regs #(RW)    t_regs;
  test_ctm_groups #(RW)  t_groups;
  test_ctm_step #(RW)    t_step;
  test_ctm_xtrig #(RW)   t_xtrig;
  test_ctm_reset #(RW)   t_reset;
  test_ctm_latency #(RW) t_latency;
  test_ctm_order #(RW)   t_order;
  test_ctm_stepret #(RW) t_stepret;
  test_ctm_stepkeep #(RW) t_stepkeep;
  t = null;
  case (name)
    "ctm_regs": begin
      t_regs = new(env, name);
      t = t_regs;
    end
    "ctm_groups": begin
      t_groups = new(env, name);
      t = t_groups;
    end
    "ctm_step": begin
      t_step = new(env, name);
      t = t_step;
    end
    "ctm_stepret": begin
      t_stepret = new(env, name);
      t = t_stepret;
    end
    "ctm_stepkeep": begin
      t_stepkeep = new(env, name);
      t = t_stepkeep;
    end
    "ctm_xtrig": begin
      t_xtrig = new(env, name);
      t = t_xtrig;
    end
    "ctm_reset": begin
      t_reset = new(env, name);
      t = t_reset;
    end
    "ctm_latency": begin
      t_latency = new(env, name);
      t = t_latency;
    end
    "ctm_order": begin
      t_order = new(env, name);
      t = t_order;
    end
    default: t = null;
  endcase
  if (t != null) t.connect(trig_tap_vif, ctl, trig_irq_if);
  return t;
endfunction

// trig_tests.svh: the tb_dts tests of the trigger unit, performance monitors and system
// message source, included in tb_dts.
// make_test_trig returns the test named by +TEST, or null when the name is not one of them.
// The trigger tests drive the taps (tap_bus[j]) through trig_tap_drv and watch the trigger
// interrupt pin: tb_dts holds the taps' virtual interfaces (trig_tap_vif) and a clk_if
// carrying irq_trigger_o (trig_irq_if), handed to each test here.
function automatic dts_test#(RW) make_test_trig(string name);
  test_trig_base #(RW)  t;
  test_trig_pc #(RW)    t_pc;
  test_trig_tap #(RW)   t_tap;
  test_trig_modes #(RW) t_modes;
  test_trig_seq #(RW)   t_seq;
  test_trig_rearm #(RW) t_rearm;
  test_trig_irq #(RW)   t_irq;
  test_trig_stim #(RW)  t_stim;
  test_trig_sync #(RW)  t_sync;
  test_trig_reset #(RW) t_reset;
  test_trig_wrap #(RW)  t_wrap;
  test_trig_carry #(RW) t_carry;
  t = null;
  case (name)
    "trig_carry": begin
      t_carry = new(env, name);
      t = t_carry;
    end
    "trig_pc": begin
      t_pc = new(env, name);
      t = t_pc;
    end
    "trig_tap": begin
      t_tap = new(env, name);
      t = t_tap;
    end
    "trig_modes": begin
      t_modes = new(env, name);
      t = t_modes;
    end
    "trig_seq": begin
      t_seq = new(env, name);
      t = t_seq;
    end
    "trig_rearm": begin
      t_rearm = new(env, name);
      t = t_rearm;
    end
    "trig_irq": begin
      t_irq = new(env, name);
      t = t_irq;
    end
    "trig_stim": begin
      t_stim = new(env, name);
      t = t_stim;
    end
    "trig_sync": begin
      t_sync = new(env, name);
      t = t_sync;
    end
    "trig_reset": begin
      t_reset = new(env, name);
      t = t_reset;
    end
    "trig_wrap": begin
      t_wrap = new(env, name);
      t = t_wrap;
    end
    default: t = null;
  endcase
  if (t != null) t.connect(trig_tap_vif, ctl, trig_irq_if);
  return t;
endfunction

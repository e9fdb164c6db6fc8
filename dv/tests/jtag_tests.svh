// jtag_tests.svh: the tb_dts tests of the debug access (JTAG TAP and debug-access port), included in tb_dts.
// make_test_jtag returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_jtag(string name);
  test_jtag_idcode #(RW)     t_idcode;
  test_jtag_bypass #(RW)     t_bypass;
  test_jtag_states #(RW)     t_states;
  test_jtag_regs #(RW)       t_regs;
  test_jtag_busy #(RW)       t_busy;
  test_jtag_error #(RW)      t_error;
  test_jtag_concurrent #(RW) t_concurrent;
  test_jtag_reset #(RW)      t_reset;
  case (name)
    "jtag_idcode": begin
      t_idcode = new(env, name);
      return t_idcode;
    end
    "jtag_bypass": begin
      t_bypass = new(env, name);
      return t_bypass;
    end
    "jtag_states": begin
      t_states = new(env, name);
      return t_states;
    end
    "jtag_regs": begin
      t_regs = new(env, name);
      return t_regs;
    end
    "jtag_busy": begin
      t_busy = new(env, name);
      return t_busy;
    end
    "jtag_error": begin
      t_error = new(env, name);
      return t_error;
    end
    "jtag_concurrent": begin
      t_concurrent = new(env, name);
      return t_concurrent;
    end
    "jtag_reset": begin
      t_reset = new(env, name);
      return t_reset;
    end
    default: return null;
  endcase
endfunction

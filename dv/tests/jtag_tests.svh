// jtag_tests.svh: the tb_dts tests of the debug access (JTAG TAP and debug-access port), included in tb_dts.
// make_test_jtag returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_jtag(string name);
  test_jtag_idcode #(RW) t_idcode;
  case (name)
    "jtag_idcode": begin
      t_idcode = new(env, name);
      return t_idcode;
    end
    default: return null;
  endcase
endfunction

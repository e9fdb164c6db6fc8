// tport_tests.svh: the tb_dts tests of the trace port and the replicator's filters (frame 10),
// included in tb_dts. make_test_tport returns the test named by +TEST, or null when the name
// is not one of them. Each test gets the capture agent on the port's pins (tport_cap) and
// the bench's TP_MAX_W.
function automatic dts_test#(RW) make_test_tport(string name);
  test_tport_kernel #(RW) t_kernel;
  test_tport_random #(RW) t_random;
  test_tport_pattern #(RW) t_pattern;
  test_tport_trig #(RW) t_trig;
  test_tport_tput #(RW) t_tput;
  case (name)
    "tport_kernel": begin
      t_kernel = new(env, name, tport_cap, TP_MAX_W);
      return t_kernel;
    end
    "tport_random": begin
      t_random = new(env, name, tport_cap, TP_MAX_W);
      return t_random;
    end
    "tport_pattern": begin
      t_pattern = new(env, name, tport_cap, TP_MAX_W);
      return t_pattern;
    end
    "tport_trig": begin
      t_trig = new(env, name, tport_cap, TP_MAX_W);
      return t_trig;
    end
    "tport_tput": begin
      t_tput = new(env, name, tport_cap, TP_MAX_W);
      return t_tput;
    end
    default: return null;
  endcase
endfunction

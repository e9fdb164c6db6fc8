// filter_tests.svh: the tb_dts tests of the trace filters (doc/filter.rst), included in
// tb_dts. make_test_filter returns the test named by +TEST, or null when the name is not one
// of them.
function automatic dts_test#(RW) make_test_filter(string name);
  test_filter_inner #(RW) t_inner;
  test_filter_priv #(RW) t_priv;
  test_filter_range #(RW) t_range;
  test_filter_ss #(RW) t_ss;
  test_filter_seq #(RW) t_seq;
  test_filter_rand #(RW) t_rand;
  test_filter_bus #(RW) t_bus;
  case (name)
    "filter_inner": begin
      t_inner = new(env, name);
      return t_inner;
    end
    "filter_priv": begin
      t_priv = new(env, name);
      return t_priv;
    end
    "filter_range": begin
      t_range = new(env, name);
      return t_range;
    end
    "filter_ss": begin
      t_ss = new(env, name);
      return t_ss;
    end
    "filter_seq": begin
      t_seq = new(env, name);
      return t_seq;
    end
    "filter_rand": begin
      t_rand = new(env, name);
      return t_rand;
    end
    "filter_bus": begin
      t_bus = new(env, name);
      return t_bus;
    end
    default: return null;
  endcase
endfunction

// msink_tests.svh: the tb_dts tests of the memory sink and replicator, included in tb_dts.
// make_test_msink returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_msink(string name);
  test_msink_kernel #(RW) t_kernel;
  test_msink_both #(RW) t_both;
  test_msink_wrap #(RW) t_wrap;
  test_msink_full #(RW) t_full;
  test_msink_flush #(RW) t_flush;
  test_msink_thresh #(RW) t_thresh;
  test_msink_ring #(RW) t_ring;
  test_msink_stop #(RW) t_stop;
  test_msink_reset #(RW) t_reset;
  test_msink_err #(RW) t_err;
  test_msink_prot #(RW) t_prot;
  test_msink_util #(RW) t_util;
  test_msink_trig #(RW) t_trig;
  case (name)
    "msink_kernel": begin
      t_kernel = new(env, name);
      return t_kernel;
    end
    "msink_both": begin
      t_both = new(env, name);
      return t_both;
    end
    "msink_wrap": begin
      t_wrap = new(env, name);
      return t_wrap;
    end
    "msink_full": begin
      t_full = new(env, name);
      return t_full;
    end
    "msink_flush": begin
      t_flush = new(env, name);
      return t_flush;
    end
    "msink_thresh": begin
      t_thresh = new(env, name);
      return t_thresh;
    end
    "msink_ring": begin
      t_ring = new(env, name);
      return t_ring;
    end
    "msink_stop": begin
      t_stop = new(env, name);
      return t_stop;
    end
    "msink_reset": begin
      t_reset = new(env, name);
      return t_reset;
    end
    "msink_prot": begin
      t_prot = new(env, name);
      return t_prot;
    end
    "msink_err": begin
      t_err = new(env, name);
      return t_err;
    end
    "msink_util": begin
      t_util = new(env, name);
      return t_util;
    end
    "msink_trig": begin
      t_trig = new(env, name);
      return t_trig;
    end
    default: return null;
  endcase
endfunction

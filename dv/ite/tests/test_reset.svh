// test_reset: reset asserted while the core retires and messages are in flight; the
// rebuilt pcs before the reset must be runs of the driven ones; after reset the registers
// are at their reset values and a new epoch traces exactly.
task automatic test_reset();
  string r;
  start_epoch($urandom_range(300, 50), $urandom_range(32, 4), 64'h0000_0000_0300_0000);
  for (int i = 0; i < 3; i++) begin
    stim.p_trap = 15;
    run_random($urandom_range(3000, 500));
    if (model.n_err > 0) fail(model.err);
    r = dec.compare(drv, 0);
    if (r != "") fail({"pc sequence before reset: ", r});
    start_epoch($urandom_range(300, 50), $urandom_range(32, 4), 64'h0, 1);
  end
  stim.p_trap = 15;
  run_random(3000 * scale);
  end_epoch();
endtask

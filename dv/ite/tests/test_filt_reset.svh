// test_filt_reset: the random test with every filter register written to its reset value
// (doc/filter.rst: an encoder whose filter registers are at reset writes the records of
// release 1): the messages must equal those of the model, whose filters then trace every
// slot, and no TRACE_OFF may appear.
task automatic test_filt_reset();
  filt_used = 1;
  for (int e = 0; e < 3; e++) begin
    reset_filters();
    start_epoch($urandom_range(2000, 20), $urandom_range(64, 4), {$urandom(), $urandom()} & ~64'h3);
    stim.p_bubble = $urandom_range(70, 0);
    stim.p_trap = $urandom_range(30, 0);
    stim.p_new_tgt = $urandom_range(60, 5);
    ts_hold_pct = $urandom_range(60, 0);
    run_random(12000 * scale);
    end_epoch();
    if (model.n_off_taken != 0) fail("TRACE_OFF with the filter registers at reset");
  end
  ts_hold_pct = 20;
  filt_used = 0;
endtask

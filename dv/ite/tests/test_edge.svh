// test_edge: restart corner cases (doc/stream.rst, restart rule and When a SYNC is emitted):
// the first valid slot after enable is a trap slot; a flush with SYNC right after an xret
// that changes privilege (the pending xret is discarded, the next instruction runs at
// another privilege); a trap slot as the first slot after a SYNC_END; two flushes with SYNC
// with nothing retired between (no second SYNC_END); a flush with SYNC while a taken
// branch waits for its target.
task automatic test_edge();
  for (int r = 0; r < 20; r++) begin
    start_epoch($urandom_range(50, 5), $urandom_range(32, 4), {32'h0, $urandom()} & ~64'h3);
    stim.trap_next = 1;
    stim.p_trap = 0;
    stim.max_handler = 3;
    wait_cycles($urandom_range(40, 5));
    // flush right after an xret
    stim.trap_next = 1;
    stim.stop_at_xret = 1;
    wait_cycles(30);
    do_flush(1);
    stim.hold = 0;
    wait_cycles($urandom_range(20, 2));
    // trap slot first after a SYNC_END, then two SYNC flushes back to back
    quiet = 1;
    wait_cycles(2);
    stim.trap_next = 1;
    do_flush(1);
    quiet = 0;
    wait_cycles($urandom_range(30, 3));
    do_flush(1);
    do_flush(1);
    wait_cycles($urandom_range(30, 3));
    // flush while a taken branch waits for its target
    stim.p_bubble = 50;
    stim.max_len = 1;
    wait_cycles(10);
    do_flush(1);
    stim.p_trap = 10;
    stim.max_len = 6;
    run_random(500);
    end_epoch();
  end
endtask

// test_sync: periodic SYNC with short periods (1, 2 and random up to 40 events) on random
// code with traps, and with period 0 (no periodic SYNC).
task automatic test_sync();
  int unsigned per[4];
  per[0] = 1;
  per[1] = 2;
  per[2] = $urandom_range(40, 3);
  per[3] = 0;
  foreach (per[i]) begin
    start_epoch(per[i], $urandom_range(64, 4), {32'h0, $urandom()} & ~64'h3);
    stim.p_trap = 15;
    run_random(6000 * scale);
    end_epoch();
  end
endtask

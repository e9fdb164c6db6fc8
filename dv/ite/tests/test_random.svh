// test_random: long random streams: sequential code, branches, jumps, indirect jumps,
// traps, random bubbles and holes, random backpressure, timestamp holds; several epochs
// with different knob settings and clock-gating thresholds.
task automatic test_random();
  for (int e = 0; e < 4; e++) begin
    start_epoch((e == 3) ? 1024 : $urandom_range(2000, 20), $urandom_range(64, 4),
                {$urandom(), $urandom()} & ~64'h3);
    stim.p_bubble = $urandom_range(70, 0);
    stim.p_trap = $urandom_range(30, 0);
    stim.p_new_tgt = $urandom_range(60, 5);
    stim.max_len = $urandom_range(12, 1);
    ts_hold_pct = $urandom_range(60, 0);
    run_random(15000 * scale);
    end_epoch();
  end
  ts_hold_pct = 20;
endtask

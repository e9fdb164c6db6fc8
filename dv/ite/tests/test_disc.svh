// test_disc: dense control flow: one-instruction blocks give two discontinuities in one
// cycle and a discontinuity whose target is a discontinuity; forced traps right after a
// taken discontinuity (a slot-0 branch whose target is a trap slot); traps inside basic
// blocks, nested traps, xret with a privilege change (user <-> machine or supervisor).
task automatic test_disc();
  start_epoch($urandom_range(400, 100), $urandom_range(32, 4), 64'h0000_0000_0001_0000);
  stim.max_len = 2;
  stim.p_bubble = 5;
  stim.p_trap = 60;
  stim.p_hole = 5;
  for (int i = 0; i < 40 * scale; i++) begin
    stim.force_trap = 1;
    ready_pct = $urandom_range(100, 50);
    wait_cycles(300);
  end
  stim.max_len = 6;
  stim.p_trap = 20;
  run_random(10000 * scale);
  end_epoch();
endtask

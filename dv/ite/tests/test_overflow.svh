// test_overflow: dense discontinuities while the output is held (msg.ready low), so the
// record buffer fills and events are dropped; then the output opens: OVERFLOW with the
// dropped count, SYNC_START at the next retired instruction, decoding resumes. Some rounds
// release the output only partly (random backpressure).
task automatic test_overflow();
  start_epoch($urandom_range(500, 100), $urandom_range(32, 4), 64'h0000_0100_0000_0000);
  stim.max_len = 2;
  stim.p_bubble = 0;
  stim.p_trap = 20;
  for (int i = 0; i < 6 * scale; i++) begin
    ready_pct = 0;
    wait_cycles($urandom_range(2000, 100));
    ready_pct = (i % 2 != 0) ? 100 : 50;
    wait_cycles($urandom_range(1500, 300));
  end
  stim.max_len = 8;
  stim.p_bubble = 20;
  run_random(3000 * scale);
  end_epoch();
endtask

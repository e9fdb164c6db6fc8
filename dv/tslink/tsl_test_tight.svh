// test tight: TSL_LOCK at its tightest (doc/ts_link.rst, Lock and Registers: TOL 0, LOSS_TOL 0,
// LOST_MAX 0, which acts as 1). The register reads back as written. Forward start: ACQUIRE
// enters LOCKED only on a good frame with D = 0, and in LOCKED any good frame with D != 0 loses
// the lock (REASON 2, LOSS, ERR_STATUS's timestamp-lock bit, the interrupt); the scoreboard's
// state machine follows every frame (tsl_env), 30 frames from the first lock, and at least one
// loss by offset must come (the quantization and the 200 ppm drift give offsets of +-1). The
// corrections go on in every state, so the accuracy bound stays on. Then, locked, one bad
// frame is LOST_MAX missing frames: SEARCH with REASON 1 (tried until the frame before it
// kept the lock, at most five times), and the follower relocks.
task automatic test_tight();
  int unsigned frames;
  int n;
  int unsigned n_off0;
  logic [31:0] v;
  bit got = 0;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 30;
  set_lock_cfg(0, 0, 0);
  standard_start(48'h0000_0066_0000, 48'h0000_0060_0000);
  rd(DB, A_TSL_LOCK, v);
  if (v != 32'h0) fail($sformatf("TSL_LOCK reads %08h after writing 0", v));
  n = 0;
  while (m_state != ST_LOCKED) begin
    frame_check();
    if (++n > 30) fail("TOL 0: not locked within 30 frames");
  end
  $display("%0t tight: locked with good frame %0d", $time, lock_frames[$]);
  acc_on = 1;
  n_off0 = n_loss_by[REASON_OFFSET];
  follow(frames);
  $display("%0t tight: %0d losses by offset in %0d frames", $time,
           n_loss_by[REASON_OFFSET] - n_off0, frames);
  if (n_loss_by[REASON_OFFSET] == n_off0)
    fail("LOSS_TOL 0: no loss by offset in the frames checked");
  for (int t = 0; t < 5 && !got; t++) begin
    n = 0;
    while (m_state != ST_LOCKED) begin
      frame_check();
      if (++n > 30) fail("TOL 0: not relocked within 30 frames");
    end
    corrupt(next_k + 1, 33);
    frame_check();
    if (m_state == ST_LOCKED) begin
      frame_check();
      got = (m_reason == REASON_MISSING && m_state == ST_SEARCH);
      if (!got) fail("LOST_MAX 0: one bad frame in LOCKED did not lose the lock");
    end else begin
      frame_check();
    end
  end
  if (!got) fail("bench: no bad frame landed in LOCKED");
  follow(6);
endtask


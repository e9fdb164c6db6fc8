// test lock: forward start. The leader's count is loaded near the carry of its low 24-bit
// half, the follower's far behind; the follower must lock with its second good frame
// (doc/ts_link.rst, Lock), then +FRAMES (default 40) frames are checked against the model
// with the accuracy bound on throughout.
task automatic test_lock();
  int unsigned frames;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 40;
  standard_start(48'h0000_00FF_C000, 48'h0000_0000_0010);
  until_locked(2, "forward start");
  follow(frames);
endtask

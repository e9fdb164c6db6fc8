// test meta: late resolution of the follower's first synchronizer stage (doc/ts_link.rst, Bit
// timing and Accuracy: one cycle of metastability resolution on each wire, inside the bound).
// The bench's stand-in (tsl_link_model, +META percent, the lists use 50): each change of each
// wire is, at random, taken one follower cycle later. The scoreboard's F follows the arrival
// at the follower's pins, so the offsets are still compared exactly; the data must still be
// sampled right (every frame decodes as the link model meant, two cycles of margin), the lock
// comes with the second good frame, and the accuracy bound 2 + skew (+ the rounded drift) is
// kept over +FRAMES (default 40) frames from a forward start and 12 from a start about 300
// ahead. The shares of reference edges and data changes that took the extra cycle are
// reported and must each be at least a quarter of them.
task automatic test_meta();
  int unsigned frames;
  longint ahead;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 40;
  if (meta_pct == 0) fail("test meta needs +META");
  standard_start(48'h0000_0088_0000, 48'h0000_0080_0000);
  until_locked(2, "forward start");
  follow(frames);
  acc_on = 0;
  wr(DB, A_TSL_CTRL, {30'h0, MODE_OFF});
  load_count(DB, 48'(longint'(lcount) + 330));
  ahead = sdiff48(count_b, lcount);
  $display("%0t meta: follower ahead by %0d cycles", $time, ahead);
  if (ahead <= 0 || ahead > longint'(period) - CHECK_CYCLES)
    fail("bench: backward start not within (0, P - 576]");
  follower_on();
  until_locked(2, "backward start");
  follow(12);
  $display("meta: extra cycle on %0d of %0d reference edges, %0d of %0d strobe changes, \
%0d of %0d data changes",
           u_link.n_ref_meta, u_link.n_ref, u_link.n_meta_s, u_link.n_chg_s, u_link.n_meta_d,
           u_link.n_chg_d);
  if (4 * u_link.n_ref_meta < u_link.n_ref || 4 * u_link.n_meta_d < u_link.n_chg_d)
    fail("bench: the extra cycle was drawn for under a quarter of the changes");
endtask

// test wrap: the 48-bit wrap (doc/timestamp.rst: the count wraps to 0 after all ones; samples
// never decrease except across a load or the wrap; doc/ts_link.rst, Follower correction and
// Microarchitecture, Offset: D is the 48-bit difference COUNT + 3 + TSL_LATENCY - F, clamped).
// Counts, receiver samples, message timestamps and the accuracy are compared modulo 2^48.
// (1) Locked across the wrap: the leader loaded about six periods before 2^48, the follower
//     2^22 behind; lock with the second good frame, then frames until one after the leader's
//     wrap, and six more, with the lock kept and the bound on; both counts must have wrapped.
// (2) Step across the wrap: follower off and loaded 2^20 behind the leader (which is past the
//     wrap: the follower is before it); on again: the first good frame has COUNT and F on the
//     two sides of the wrap and D of about +2^20, the step takes the follower over the wrap;
//     lock with the second good frame.
// (3) Pause across the wrap: follower off; the leader loaded so that a reference edge six or
//     seven periods on has COUNT 300 before 2^48, the follower loaded about 380 ahead (past
//     the wrap at that edge); follower on just before that frame: its D is about -380, a pause
//     across the wrap, and the second good frame locks.
task automatic test_wrap();
  localparam logic [47:0] TOP = 48'hFFFF_FFFF_FFFF;  // the count's last value before 0
  longint pp = longint'((period < PERIOD_MIN) ? PERIOD_MIN : period);
  logic [47:0] lead0;
  longint ahead;
  int unsigned s0;
  int n;
  lead0 = TOP - 48'(6 * pp + 1500);
  standard_start(lead0, lead0 - 48'h40_0000, 3000);
  until_locked(2, "start before the wrap");
  // (1) frames until a locked frame's COUNT has wrapped, then six more
  n = 0;
  while (n_wrap_locked == 0) begin
    frame_check();
    n++;
    if (n > 12) fail("no locked frame across the leader's wrap");
  end
  follow(6);
  if (m_state != ST_LOCKED) fail("lock lost across the wrap");
  if (u_mon_a.n_wraps == 0 || u_mon_b.n_wraps == 0)
    fail($sformatf("wraps seen: leader %0d, follower %0d", u_mon_a.n_wraps, u_mon_b.n_wraps));
  $display("%0t wrap: locked across the wrap (leader count %012h, follower %012h)", $time, lcount,
           count_b);
  // (2) step across the wrap
  acc_on = 0;
  wr(DB, A_TSL_CTRL, {30'h0, MODE_OFF});
  u_mon_b.armed = 0;
  load_count(DB, lcount - 48'h10_0000);
  arm(3000);
  ahead = sdiff48(count_b, lcount);
  $display("%0t wrap: follower %012h, leader %012h, follower ahead by %0d", $time, count_b, lcount,
           ahead);
  if (count_b[47] != 1'b1 || lcount[47] != 1'b0) fail("bench: counts not across the wrap");
  s0 = n_straddle;
  follower_on();
  until_locked(2, "step across the wrap");
  if (n_straddle == s0) fail("no good frame with COUNT and F across the wrap (step)");
  follow(3);
  // (3) pause across the wrap
  acc_on = 0;
  wr(DB, A_TSL_CTRL, {30'h0, MODE_OFF});
  wrap_place_pause(pp);
  s0 = n_straddle;
  follower_on();
  until_locked(2, "pause across the wrap");
  if (n_straddle == s0) fail("no good frame with COUNT and F across the wrap (pause)");
  follow(4);
  $display("wrap: %0d locked frames across the wrap, %0d frames with COUNT and F across it",
           n_wrap_locked, n_straddle);
endtask

// Part (3) of test wrap: loads the leader so that the COUNT of a reference edge r, at least
// six periods on, is 300 before 2^48 (a load does not move the reference edges: only a MODE
// change or a wake restarts the period), then the follower about 380 cycles ahead of the
// leader, then waits for the frame before r to pass the follower's pins; the caller turns the
// follower on, so r is the first frame it takes. The APB latency of a load is learnt from each
// attempt (at most four), the placement checked after it.
task automatic wrap_place_pause(longint pp);
  localparam logic [47:0] TOP = 48'hFFFF_FFFF_FFFF;
  longint r;
  longint c;
  longint err;
  longint lat_l = 0;
  longint lat_f = 0;
  longint ahead = 0;
  bit ok = 0;
  u_mon_a.armed = 0;
  u_mon_b.armed = 0;
  for (int i = 0; i < 4 && !ok; i++) begin
    @(negedge ltrace_clk);
    #1;
    c = u_fmon.cycles;
    r = u_fmon.last_ref_cyc + pp;
    while (r - c < 6 * pp) r += pp;  // time for the loads and the monitors' settle
    load_count(DA, TOP - 48'd299 - 48'(r - c - lat_l));
    // past the load and the 64-cycle guard between two announcements
    repeat (100) @(posedge ltrace_clk);
    @(negedge ltrace_clk);
    #1;
    err = sdiff48(lcount + 48'(r - u_fmon.cycles), TOP - 48'd299);
    $display("%0t wrap: leader load %0d: reference edge in %0d cycles, COUNT %0d from the target",
             $time, i, r - u_fmon.cycles, err);
    lat_l -= err;
    ok = (err >= -25 && err <= 25);
  end
  if (!ok) fail("bench: leader COUNT not placed before the wrap");
  ok = 0;
  for (int i = 0; i < 4 && !ok; i++) begin
    load_count(DB, lcount + 48'(380 + lat_f));
    wait_fcycles(100);
    ahead = sdiff48(count_b, lcount);
    $display("%0t wrap: follower load %0d: ahead by %0d", $time, i, ahead);
    lat_f += 380 - ahead;
    ok = (ahead >= 335 && ahead <= 425);
  end
  if (!ok) fail("bench: follower not placed ahead across the wrap");
  arm(3000);
  // The frame before r must have arrived at the follower, and r not yet.
  if (u_fmon.cycles > r - 300) fail("bench: placement took too long");
  while (u_fmon.cycles < r - pp + 40) @(negedge ltrace_clk);
  $display("%0t wrap: follower ahead by %0d, next reference edge COUNT %012h", $time, sdiff48(
           count_b, lcount), lcount + 48'(r - u_fmon.cycles));
endtask

// test ppm: the follower's trace clock at the ends of the page's assumption (+PPM: the lists
// run +1,000 and -1,000 ppm, PPM_MAX; doc/ts_link.rst, Assumptions, Lock, Accuracy). At
// TSL_PERIOD 1,024 the two counts drift 1.02 cycles apart between corrections, so the bound is
// 3 + the uncompensated skew (the bench's limit adds the drift rounded, tb_tslink). Forward
// start: lock with the second good frame, +FRAMES (default 30) frames; the corrections cancel
// the drift: a faster follower (PPM > 0) gains on the leader and is held back by pauses
// (D < 0), a slower one steps forward (D > 0), so over n locked frames the offsets sum to
// -n x PPM x 1,024 / 10^6 within twice the bound (the difference at either end is within it),
// and most nonzero offsets have the sign opposite to PPM. Then, after a MODE change, a start
// about 300 cycles ahead: lock with the second good frame, 12 frames.
task automatic test_ppm();
  int unsigned frames;
  longint sum_d = 0;
  int n_good = 0;
  int n_with = 0;
  int n_against = 0;
  real exp_sum;
  longint ahead;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 30;
  standard_start(48'h0000_0055_0000, 48'h0000_0050_0000);
  until_locked(2, "forward start");
  for (int i = 0; i < int'(frames); i++) begin
    frame_check();
    if (!bad_frame.exists(next_k - 1)) begin
      sum_d += m_offset;
      n_good++;
      if (m_offset != 0 && ((m_offset < 0) == (ppm > 0.0))) n_with++;
      if (m_offset != 0 && ((m_offset < 0) != (ppm > 0.0))) n_against++;
    end
  end
  exp_sum = -real'(n_good) * ppm * real'((period < PERIOD_MIN) ? PERIOD_MIN : period) / 1.0e6;
  $display("%0t ppm: %0d locked frames, offsets sum to %0d (drift %.1f), %0d against the \
drift, %0d with it", $time,
           n_good, sum_d, exp_sum, n_with, n_against);
  if (real'(sum_d) - exp_sum > 2.0 * acc_limit || exp_sum - real'(sum_d) > 2.0 * acc_limit)
    fail($sformatf(
         "offsets sum to %0d over %0d frames, the drift asks for %.1f", sum_d, n_good, exp_sum));
  if (n_with <= n_against) fail("the corrections do not oppose the clock offset");
  acc_on = 0;
  wr(DB, A_TSL_CTRL, {30'h0, MODE_OFF});
  load_count(DB, 48'(longint'(lcount) + 330));
  ahead = sdiff48(count_b, lcount);
  $display("%0t ppm: follower ahead by %0d cycles", $time, ahead);
  if (ahead <= 0 || ahead > longint'(period) - CHECK_CYCLES)
    fail("bench: backward start not within (0, P - 576]");
  follower_on();
  until_locked(2, "backward start");
  follow(12);
endtask

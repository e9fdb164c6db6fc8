// test period: TSL_PERIOD at the ends of its range (doc/ts_link.rst, Period, Lock, Registers;
// doc/registers.rst, frame 1: [23:0], reset 8,192, values below 1,024 act as 1,024, the
// follower's missing-frame limit is its own period plus a quarter). +PERIOD is the leader's,
// +FPERIOD the follower's. Checked: both registers read back as written ([23:0]; a write with
// bit 24 set keeps [23:0]); the leader's reference edges max(PERIOD, 1024) apart
// (tsl_frame_mon); lock with the second good frame and +FRAMES frames (default 8) checked;
// one bad frame, then two in a row: each a missing frame exactly when the follower's limit
// L = max(FPERIOD, 1024) x 5 / 4 passes before the next good frame (tsl_env, frame_check: at
// FPERIOD 16,777,215 none is, so the lock holds through both). Then the leader is stopped
// after a good frame and, for +MISSING limits (default LOST_MAX), TSL_LOST is read 150
// follower cycles before and 40 after each n x L from that frame's reference-edge latch: n - 1
// before, n after; LOCKED until LOST_MAX, then SEARCH with REASON 1. With +MISSING=0 the leader
// is instead restarted with TSL_PERIOD 16,777,215 and must send no frame in +QUIET leader
// cycles (default 200,000; a frame comes only 16,777,220 cycles after the restart, Leader
// timing); the follower, at its own period, declares no missing frame in that time either.
task automatic test_period();
  int unsigned frames;
  int unsigned nmiss;
  int unsigned quiet;
  int unsigned pf = (fperiod < PERIOD_MIN) ? PERIOD_MIN : fperiod;
  longint lim = longint'(pf) + longint'(pf / 4);
  logic [31:0] v;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 8;
  if (!$value$plusargs("MISSING=%d", nmiss)) nmiss = m_lost_max;
  if (!$value$plusargs("QUIET=%d", quiet)) quiet = 200000;
  // Read back: [23:0] as written, bits above ignored.
  wr(DA, A_TSL_PERIOD, 32'h0100_0000 | period);
  rd(DA, A_TSL_PERIOD, v);
  if (v != 32'(period) & 32'hFF_FFFF)
    fail($sformatf("leader TSL_PERIOD reads %08h after writing %08h", v, 32'h0100_0000 | period));
  standard_start(48'h0000_0012_0000, 48'h0000_0010_0000);
  rd(DA, A_TSL_PERIOD, v);
  if (v != 32'(period)) fail($sformatf("leader TSL_PERIOD reads %0d, written %0d", v, period));
  rd(DB, A_TSL_PERIOD, v);
  if (v != 32'(fperiod)) fail($sformatf("follower TSL_PERIOD reads %0d, written %0d", v, fperiod));
  until_locked(2, "start");
  follow(frames);
  corrupt(next_k + 1, 30);
  follow(3);
  corrupt(next_k + 1, 50);
  corrupt(next_k + 2, 5, 1);
  // The second of two bad frames with the lock lost (limit L < 2 leader periods) is no longer
  // within the bound's window: accuracy off from here to the next lock.
  follow(1);
  if (lim < 3 * longint'((period < PERIOD_MIN) ? PERIOD_MIN : period)) acc_on = 0;
  follow(2);
  if (m_state != ST_LOCKED) until_locked(2, "after two bad frames");
  follow(2);
  if (nmiss == 0) begin
    int unsigned n0;
    int unsigned lost0;
    // The leader restarted at the largest period sends nothing for the cycles simulated.
    acc_on = 0;
    leader_off();
    rd(DB, A_TSL_LOST, v);
    lost0 = v;
    n0 = u_fmon.n_frames;
    leader_on(32'hFF_FFFF);
    rd(DA, A_TSL_PERIOD, v);
    if (v != 32'hFF_FFFF) fail($sformatf("leader TSL_PERIOD reads %08h after 00ffffff", v));
    repeat (quiet) @(posedge ltrace_clk);
    if (u_fmon.n_frames != n0 || u_fmon.in_frame)
      fail($sformatf("leader at TSL_PERIOD 16777215 sent a frame within %0d cycles", quiet));
    rd(DB, A_TSL_LOST, v);
    $display("%0t period: no frame in %0d leader cycles at TSL_PERIOD 16777215; follower \
TSL_LOST %0d (was %0d)", $time,
             quiet, v, lost0);
    if (longint'(quiet) < lim && v != lost0)
      fail("follower declared a missing frame before its limit");
    cov.cg_cfg.sample(32'hFF_FFFF, fperiod, ppm_i, m_tol, m_loss_tol, m_lost_max_w);
    acc_on = 0;
    return;
  end
  missing_windows(lim, nmiss);
endtask

// test loose: TSL_LOCK at its widest (doc/ts_link.rst, Lock and Registers: TOL 255, LOSS_TOL
// 255, LOST_MAX 15). The register reads back as written. Start with the follower about 3,000
// cycles ahead: each good frame's pause gains TSL_PERIOD - 576 cycles, and ACQUIRE enters
// LOCKED at the first good frame from the second on with |D| <= 255, by good frame
// max(2, 1 + ceil((ahead - 255) / (TSL_PERIOD - 576))); the pause that frame asks for is still
// to come, so the accuracy bound starts one frame later (the page states it for LOCKED; with
// TOL above 2 it holds only after that correction). The leader's count loaded 200 forward
// (D about +200 <= LOSS_TOL): the step is taken and the lock kept; then 300 forward: the lock
// is lost with REASON 2 and retaken with the second good frame. Then the leader stops: the
// follower stays LOCKED through 14 missing frames and returns to SEARCH with REASON 1 at the
// 15th, each declared one limit (TSL_PERIOD x 5 / 4) after the previous one (missing_windows);
// the leader restarts and the follower relocks.
task automatic test_loose();
  longint ahead;
  longint gain = longint'((period < PERIOD_MIN) ? PERIOD_MIN : period) - CHECK_CYCLES;
  int unsigned pf = (fperiod < PERIOD_MIN) ? PERIOD_MIN : fperiod;
  logic [31:0] v;
  set_lock_cfg(255, 255, 15);
  standard_start(48'h0000_0077_0000, 48'h0000_0077_0000 + 48'd3000);
  rd(DB, A_TSL_LOCK, v);
  if (v != 32'h000F_FFFF) fail($sformatf("TSL_LOCK reads %08h after writing 000fffff", v));
  ahead = sdiff48(count_b, lcount);
  $display("%0t loose: follower ahead by %0d cycles", $time, ahead);
  until_locked((ahead - 255 <= gain) ? 2 : int'(1 + (ahead - 255 + gain - 1) / gain),
               "start ahead, TOL 255");
  acc_on = 0;
  frame_check();
  acc_on = 1;
  follow(4);
  // A step within LOSS_TOL keeps the lock.
  acc_on = 0;
  load_count(DA, 48'(longint'(lcount) + 200));
  follow(2);
  if (m_state != ST_LOCKED || n_loss_by[REASON_OFFSET] != 0)
    fail("a 200-cycle offset lost the lock with LOSS_TOL 255");
  acc_on = 1;
  follow(2);
  acc_on = 0;
  load_count(DA, 48'(longint'(lcount) + 300));
  for (int n = 0; n < 2 && m_state == ST_LOCKED; n++) frame_check();
  if (m_state == ST_LOCKED || m_reason != REASON_OFFSET)
    fail("a 300-cycle offset did not lose the lock with LOSS_TOL 255");
  until_locked(2, "after the leader's load");
  acc_on = 0;
  frame_check();
  acc_on = 1;
  follow(2);
  missing_windows(longint'(pf) + longint'(pf / 4), 15);
endtask

// tsl_env.svh: the bench's shared tasks and the follower's scoreboard (included in
// tb_tslink). Register access per die, trace set-up and the program loop, leader and
// follower control, and frame_check(): for frame k at the follower's pins, at 620 follower
// cycles after its reference edge arrived (past the frame's end, 576 cycles, and the
// follower's decision), the registers are read and compared with the model:
// - the offset D = COUNT + TSL_RX_LAT + TSL_LATENCY - F (doc/ts_link.rst, Follower
//   correction), COUNT from the leader-side decoder, F the follower count in the cycle of
//   its registered rise (tsl_rx_probe); TSL_OFFSET must equal it within one cycle (an arrival
//   on a follower edge may be sampled either way), clamped as the page states; the number of
//   exact matches is reported;
// - the lock state machine (Lock), run on the frames' outcomes: a good frame moves SEARCH to
//   ACQUIRE, ACQUIRE to LOCKED with |D| <= TOL, LOCKED to SEARCH with |D| > LOSS_TOL; a bad
//   frame (one the link model corrupted) counts in TSL_CRC_ERR and, in ACQUIRE or LOCKED, is a
//   missing frame (TSL_LOST; LOST_MAX consecutive in LOCKED lose the lock). The decisions
//   use the offset read, once it has matched the model within the quantization;
// - TSL_GOOD advances by one per good frame, TSL_OFFSET is unchanged by a bad one, LOSS and
//   ERR_STATUS's timestamp-lock bit and the error interrupt follow a loss.
// Offsets and count differences are taken modulo 2^48 (tsl_pkg::sdiff48): D is the 48-bit
// difference of the page's Offset pipeline, clamped, so a frame whose COUNT and F lie on the
// two sides of the wrap gives the small offset. Each checked frame and each event of the link
// is sampled into tsl_coverage.

// Model of the follower's registers
logic [1:0] m_state = ST_OFF;
bit m_loss = 0;
logic [1:0] m_reason = REASON_NONE;
int unsigned m_crc = 0;
int unsigned m_lost = 0;
int unsigned m_consec = 0;
int unsigned m_run_bad = 0;  // consecutive bad frames since the last good one
int unsigned m_run_miss = 0;  // missing frames declared in that run
int unsigned m_tol = 2;
int unsigned m_loss_tol = 8;
int unsigned m_lost_max = 2;  // effective LOST_MAX (max(field, 1))
int unsigned m_lost_max_w = 2;  // LOST_MAX field as written
int m_offset = 0;  // last good frame's offset read
logic [31:0] m_good = 0;  // last TSL_GOOD read
bit m_good_known = 0;
int next_k = 0;  // next frame to check
bit bad_frame[int];  // frames the link model corrupted
int unsigned n_checked = 0;
int unsigned n_good_seen = 0;
int lock_frames[$];  // good frames from a start to LOCKED, per start
int unsigned good_since_start = 0;
int unsigned n_offsets_cmp = 0;
int unsigned n_offsets_exact = 0;
int max_off_err = 0;  // largest |TSL_OFFSET - model D|
int bad_kind[int];  // tsl_coverage BAD_* of each corrupted frame
int unsigned n_wrap_locked = 0;  // locked frames whose COUNT wrapped from the previous one
int unsigned n_straddle = 0;  // good frames whose COUNT and F lie on the two sides of the wrap
int unsigned n_loss_by[4] = '{0, 0, 0, 0};  // losses of lock by REASON

function automatic void cov_event(int unsigned ev);
  cov.cg_event.sample(ev, tsl_coverage::ppm_sign(ppm_i));
endfunction

// TSL_LOCK fields as written: the model takes LOST_MAX 0 as 1 (doc/ts_link.rst, Registers).
function automatic void set_lock_cfg(int unsigned tol, int unsigned loss_tol,
                                     int unsigned lost_max);
  m_tol = tol;
  m_loss_tol = loss_tol;
  m_lost_max_w = lost_max;
  m_lost_max = (lost_max == 0) ? 1 : lost_max;
endfunction

// Records a loss of lock decided outside frame_check (missing frames with no frame at all).
function automatic void model_loss(logic [1:0] reason);
  n_loss_by[reason]++;
  m_state = ST_SEARCH;
  m_loss = 1;
  m_reason = reason;
  good_since_start = 0;
  cov_event(
    (reason == REASON_MISSING) ? tsl_coverage::EV_LOSS_MISSING : tsl_coverage::EV_LOSS_OFFSET);
endfunction

function automatic void fail(string why);
  $display("TEST FAILED: %0t %s", $time, why);
  $fatal(1);
endfunction

function automatic string dname(int d);
  return (d == DA) ? "leader die" : "follower die";
endfunction

task automatic wr(int d, logic [16:0] a, logic [31:0] v);
  bit err;
  apbm[d].write(a, v, 4'hF, err);
  if (err) fail($sformatf("%s: write %05h = %08h: PSLVERR", dname(d), a, v));
endtask

task automatic rd(int d, logic [16:0] a, output logic [31:0] v);
  bit err;
  apbm[d].read(a, v, err);
  if (err) fail($sformatf("%s: read %05h: PSLVERR", dname(d), a));
  if ($isunknown(v)) fail($sformatf("%s: read %05h: %08h has unknown bits", dname(d), a, v));
endtask

task automatic wait_fcycles(int unsigned n);
  repeat (n) @(posedge trace_clk[DB]);
endtask

// Encoder of core 0, funnel and on-chip sink on; the program loop on core 0.
task automatic start_trace(int d);
  wr(d, A_ITE0_CTRL + 17'h004, 256);
  wr(d, A_ITE0_CTRL, 1);
  wr(d, A_SINK_CTRL, 1);
  wr(d, A_FUN_CTRL, 1);
  rt_stop[d] = 0;
  rt_idle[d] = 0;
  fork
    automatic int dd = d;
    begin
      int unsigned n = 0;
      while (!rt_stop[dd]) begin
        rt[dd].gen_random(2000, seed * 97 + dd * 13 + n);
        rt[dd].bubble_pct = 30;
        rt[dd].run();
        n++;
      end
      rt_idle[dd] = 1;
    end
  join_none
endtask

task automatic stop_program(int d);
  rt_stop[d] = 1;
  wait (rt_idle[d]);
endtask

// TS_CTRL.LOAD of a die (or of the model leader). After arm() only forward loads are made.
task automatic load_count(int d, logic [47:0] v);
  if (d == DA && model_leader) begin
    @(posedge ltrace_m);
    m_load_val <= v;
    m_load <= 1'b1;
    @(posedge ltrace_m);
    m_load <= 1'b0;
    return;
  end
  wr(d, A_TS_LOAD_LO, v[31:0]);
  wr(d, A_TS_LOAD_HI, {16'h0, v[47:32]});
  wr(d, A_TS_CTRL, 32'h3);
endtask

// The monitors start settle leader cycles after the last load: a message stamped before a load
// can reach the packetizer well after it (a load to near 2^48 is a step back modulo 2^48).
task automatic arm(int unsigned settle = 64);
  repeat (settle) @(posedge ltrace_clk);
  u_mon_a.armed = !model_leader;
  u_mon_b.armed = 1;
endtask

// Leader: frames every per cycles from now (die A's TSL_CTRL, or the model).
task automatic leader_on(int unsigned per);
  u_fmon.exp_period = (per < PERIOD_MIN) ? PERIOD_MIN : per;
  u_fmon.last_ref_cyc = -1;
  if (model_leader) begin
    @(posedge ltrace_m);
    m_period <= 24'(per);
    m_en <= 1'b1;
  end else begin
    wr(DA, A_TSL_PERIOD, per);
    wr(DA, A_TSL_CTRL, {30'h0, MODE_LEADER});
  end
endtask

// Stops the leader in the gap after a frame (a frame is never cut).
task automatic leader_off();
  int unsigned n0 = u_fmon.n_frames;
  wait (u_fmon.n_frames != n0);
  if (model_leader) begin
    @(posedge ltrace_m);
    m_en <= 1'b0;
  end else begin
    wr(DA, A_TSL_CTRL, {30'h0, MODE_OFF});
  end
  u_fmon.exp_period = 0;
endtask

// Follower on (MODE 2): the model restarts in SEARCH. The follower's own TSL_PERIOD sets its
// missing-frame limit (doc/registers.rst, frame 1): it is written with the leader's period.
task automatic follower_on();
  wr(DB, A_TSL_PERIOD, fperiod);
  wr(DB, A_TSL_LATENCY, latency);
  wr(DB, A_TSL_LOCK, {12'h0, 4'(m_lost_max_w), 8'(m_loss_tol), 8'(m_tol)});
  cov.cg_cfg.sample(period, fperiod, ppm_i, m_tol, m_loss_tol, m_lost_max_w);
  wr(DB, A_TSL_CTRL, {30'h0, MODE_FOLLOWER});
  model_restart();
endtask

function automatic void model_restart();
  m_state = ST_SEARCH;
  m_consec = 0;
  m_good_known = 0;
  good_since_start = 0;
  next_k = u_rx.arr_t.size();
endfunction

// Clears the W1C status, the counters and the error bits of the follower die.
task automatic clear_follower_status();
  wr(DB, A_TSL_STATUS, 32'h100);
  wr(DB, A_TSL_CRC_ERR, 0);
  wr(DB, A_TSL_LOST, 0);
  wr(DB, A_ERR_STATUS, 32'h1 << ERR_TSL_BIT);
  wr(DB, A_IRQ_STATUS, 32'h1 << IRQ_ERR_BIT);
  m_loss = 0;
  m_crc = 0;
  m_lost = 0;
endtask

// Model offset of frame k.
function automatic longint model_d(int k);
  longint d = sdiff48(u_fmon.f_count[k] + 48'(RX_LAT + latency), u_rx.f_at[k]);
  if (d > 64'sh7fff_ffff) d = 64'sh7fff_ffff;
  if (d < -64'sh8000_0000) d = -64'sh8000_0000;
  return d;
endfunction

task automatic wait_frame_end(int k);
  time t;
  wait (u_rx.arr_t.size() > k);
  t = u_rx.arr_t[k] + time'(620.0 * tb_ps);
  if ($time < t) #(t - $time);
  wait (u_fmon.f_count.size() > k && u_rx.f_at.size() > k);
endtask

// Checks frame next_k (see the header) and advances.
task automatic frame_check();
  int k = next_k;
  logic [31:0] st;
  logic [31:0] off;
  logic [31:0] good;
  logic [31:0] crc;
  logic [31:0] lost;
  logic [31:0] err;
  bit          is_good;
  longint      dm;
  logic [1:0]  st0 = m_state;
  int unsigned corr = tsl_coverage::CORR_NA;
  int unsigned kind = tsl_coverage::BAD_NONE;
  wait_frame_end(k);
  // A frame the link model corrupted or a stop of the leader cut is bad.
  is_good = !bad_frame.exists(k) && !u_fmon.f_cut.exists(k);
  wait (u_rx.rx_ok.size() > k);
  if (u_rx.rx_ok[k] != is_good)
    fail($sformatf(
         "frame %0d: decoded at the follower's pins as %s, the link model made it %s",
         k,
         u_rx.rx_ok[k] ? "good" : "bad",
         is_good ? "good" : "bad"
         ));
  rd(DB, A_TSL_STATUS, st);
  rd(DB, A_TSL_OFFSET, off);
  rd(DB, A_TSL_GOOD, good);
  rd(DB, A_TSL_CRC_ERR, crc);
  rd(DB, A_TSL_LOST, lost);
  rd(DB, A_ERR_STATUS, err);
  dm = model_d(k);
  if (is_good) begin
    int od = int'(off) - int'(dm);
    if (od < 0) od = -od;
    n_offsets_cmp++;
    if (od == 0) n_offsets_exact++;
    if (od > max_off_err) max_off_err = od;
    if (od > 1)
      fail($sformatf(
           "frame %0d: TSL_OFFSET %0d, model D %0d (COUNT %0d, F %0d)",
           k,
           int'(off),
           dm,
           u_fmon.f_count[k],
           u_rx.f_at[k]
           ));
    m_offset = int'(off);
    corr = (m_offset > 0) ? tsl_coverage::CORR_STEP :
        (m_offset < 0) ? tsl_coverage::CORR_PAUSE : tsl_coverage::CORR_NONE;
    if (m_offset > 0) cov_event(tsl_coverage::EV_STEP);
    if (m_offset < 0) cov_event(tsl_coverage::EV_PAUSE);
    // COUNT and F on the two sides of the wrap (bit 47 differs, the offset small)
    if (u_fmon.f_count[k][47] != u_rx.f_at[k][47] && (dm < 64'sh8000_0000) &&
        (dm > -64'sh8000_0000)) begin
      n_straddle++;
      $display("%0t frame %0d: COUNT %012h and F %012h across the wrap, offset %0d", $time, k,
               u_fmon.f_count[k], u_rx.f_at[k], m_offset);
      cov_event((m_offset < 0) ? tsl_coverage::EV_WRAP_PAUSE : tsl_coverage::EV_WRAP_STEP);
    end
    if (st0 == ST_LOCKED && k > 0 && u_fmon.f_count[k] < u_fmon.f_count[k-1]) begin
      n_wrap_locked++;
      cov_event(tsl_coverage::EV_WRAP_LOCKED);
    end
    m_consec = 0;
    m_run_bad = 0;
    m_run_miss = 0;
    n_good_seen++;
    good_since_start++;
    case (m_state)
      ST_SEARCH: m_state = ST_ACQUIRE;
      ST_ACQUIRE: if ((m_offset < 0 ? -m_offset : m_offset) <= int'(m_tol)) begin
          m_state = ST_LOCKED;
          lock_frames.push_back(good_since_start);
          cov_event(tsl_coverage::EV_LOCK);
        end
      ST_LOCKED: begin
        if ((m_offset < 0 ? -m_offset : m_offset) > int'(m_loss_tol)) model_loss(REASON_OFFSET);
      end
      default: ;
    endcase
    if (m_good_known && good != m_good + 1)
      fail($sformatf("frame %0d (good): TSL_GOOD %0d after %0d", k, good, m_good));
    m_good = good;
    m_good_known = 1;
  end else begin
    kind = u_fmon.f_cut.exists(k) ? tsl_coverage::BAD_CUT :
      bad_kind.exists(k) ? bad_kind[k] : tsl_coverage::BAD_NONE;
    cov_event(tsl_coverage::EV_CRC_ERR);
    m_crc++;
    if (int'(off) != m_offset)
      fail($sformatf("frame %0d (bad): TSL_OFFSET %0d changed from %0d", k, int'(off), m_offset));
    if (m_good_known && good != m_good)
      fail($sformatf("frame %0d (bad): TSL_GOOD %0d after %0d", k, good, m_good));
    if (m_state inside {ST_ACQUIRE, ST_LOCKED}) begin
      // Missing frames (Lock): one each time the follower's limit L = P + P/4 (its own
      // TSL_PERIOD) passes with no good frame, from the last good reference edge. After b bad
      // frames in a row the next good one comes (b + 1) leader periods after the last good, so
      // floor(((b + 1) x P_leader - 1) / L) have been declared by then (one per bad frame at
      // the smallest period).
      int unsigned pl = (period < PERIOD_MIN) ? PERIOD_MIN : period;
      int unsigned pf = (fperiod < PERIOD_MIN) ? PERIOD_MIN : fperiod;
      longint unsigned lim = longint'(pf) + longint'(pf / 4);
      int unsigned n_exp;
      m_run_bad++;
      n_exp = int'((longint'(m_run_bad + 1) * pl - 1) / lim);
      for (int unsigned i = m_run_miss; i < n_exp && m_state != ST_SEARCH; i++) begin
        m_lost++;
        m_consec++;
        cov_event(tsl_coverage::EV_LOST);
        if (m_state == ST_LOCKED && m_consec >= m_lost_max) model_loss(REASON_MISSING);
      end
      m_run_miss = n_exp;
    end
  end
  n_checked++;
  cov.cg_frame.sample(is_good, kind, corr, {st0, m_state}, tsl_coverage::ppm_sign(ppm_i),
                      (u_link.ref_meta.size() > k) ? u_link.ref_meta[k] : 1'b0);
  $display("%0t frame %0d %s: COUNT %012h model D %0d, TSL_OFFSET %0d, STATUS %03h, GOOD %0d, \
CRC_ERR %0d, LOST %0d",
           $time, k, is_good ? "good" : "bad ", u_fmon.f_count[k], dm, int'(off), st, good, crc,
           lost);
  if (crc[15:0] != 16'(m_crc))
    fail($sformatf("frame %0d: TSL_CRC_ERR %0d, model %0d", k, crc[15:0], m_crc));
  // A missing frame is decided after the bad frame's end; the states and the lost count are
  // compared at good frames (the decision is then long past).
  if (is_good) begin
    if (st[1:0] != m_state)
      fail($sformatf("frame %0d: TSL_STATUS.STATE %0d, model %0d", k, st[1:0], m_state));
    if (st[STATUS_LOCKED_BIT] != (m_state == ST_LOCKED))
      fail($sformatf(
           "frame %0d: TSL_STATUS.LOCKED %0d in state %0d", k, st[STATUS_LOCKED_BIT], m_state));
    if (st[STATUS_LOSS_BIT] != m_loss)
      fail($sformatf("frame %0d: TSL_STATUS.LOSS %0d, model %0d", k, st[STATUS_LOSS_BIT], m_loss));
    if (m_loss && st[11:10] != m_reason)
      fail($sformatf("frame %0d: TSL_STATUS.REASON %0d, model %0d", k, st[11:10], m_reason));
    if (lost[15:0] != 16'(m_lost))
      fail($sformatf("frame %0d: TSL_LOST %0d, model %0d", k, lost[15:0], m_lost));
    if (err[ERR_TSL_BIT] != m_loss)
      fail($sformatf("frame %0d: ERR_STATUS %08h, lock lost %0d", k, err, m_loss));
    if (irq_error[DB] !== m_loss)
      fail($sformatf("frame %0d: irq_error %b, lock lost %0d", k, irq_error[DB], m_loss));
  end
  next_k = k + 1;
endtask

// Checks the next n frames.
task automatic follow(int n);
  repeat (n) frame_check();
endtask

// Checks frames until the model is LOCKED (at most max good frames), accuracy on after.
task automatic until_locked(int max, string why);
  int n = 0;
  while (m_state != ST_LOCKED) begin
    frame_check();
    n++;
    if (n > max + 4) fail($sformatf("%s: not locked after %0d frames", why, n));
  end
  if (lock_frames[$] > max)
    fail($sformatf("%s: locked with good frame %0d, the page states %0d", why, lock_frames[$], max
         ));
  $display("%0t %s: locked with good frame %0d", $time, why, lock_frames[$]);
  acc_on = 1;
endtask

// Corrupts bit b of frame k (counted as the link model counts; k must not have started:
// the tests name a frame at least one after the next to check). second: the model's second
// slot, for two frames in a row.
function automatic void corrupt(int k, int unsigned b, bit second = 0);
  bad_kind[k] = (b >= 64) ? tsl_coverage::BAD_MARK : (b >= 16) ? tsl_coverage::BAD_COUNT :
      tsl_coverage::BAD_CRC;
  if (second) begin
    u_link.flip_frame2 = k;
    u_link.flip_bit2 = b;
  end else begin
    u_link.flip_frame = k;
    u_link.flip_bit = b;
  end
  bad_frame[k] = 1;
endfunction

// Standard start: reset values checked, traffic on both dies, counts loaded, follower on,
// leader on.
task automatic standard_start(logic [47:0] lead_v, logic [47:0] foll_v, int unsigned settle = 64);
  logic [31:0] v;
  rd(DB, A_TSL_STATUS, v);
  if (v != 32'h0) fail($sformatf("follower TSL_STATUS %08h at reset", v));
  rd(DB, A_TSL_PERIOD, v);
  if (v != 32'd8192) fail($sformatf("TSL_PERIOD %0d at reset, the page states 8192", v));
  rd(DB, A_TSL_LOCK, v);
  if (v != 32'h0002_0802) fail($sformatf("TSL_LOCK %08h at reset, the page states 00020802", v));
  wr(DB, A_IRQ_ENABLE, 32'h1 << IRQ_ERR_BIT);
  if (!model_leader) start_trace(DA);
  start_trace(DB);
  load_count(DA, lead_v);
  load_count(DB, foll_v);
  arm(settle);
  follower_on();
  rd(DB, A_TSL_STATUS, v);
  if (v[1:0] != ST_SEARCH) fail($sformatf("follower TSL_STATUS %08h after MODE 2", v));
  leader_on(period);
endtask

task automatic report_end();
  $display("tb_tslink: %0d frames decoded on the leader side, %0d checked at the follower \
(%0d good), %0d offsets compared (%0d exact), largest |TSL_OFFSET - model| %0d",
           u_fmon.n_frames, n_checked, n_good_seen, n_offsets_cmp, n_offsets_exact, max_off_err);
  $display("tb_tslink: count samples %0d / %0d, receiver samples %0d / %0d, messages %0d / %0d, \
follower forward steps %0d (largest %0d)",
           u_mon_a.n_count, u_mon_b.n_count, u_mon_a.n_recv, u_mon_b.n_recv, u_mon_a.n_msg,
           u_mon_b.n_msg, u_mon_b.n_steps, u_mon_b.max_step);
  $display("tb_tslink: count wraps %0d / %0d, locked frames across the wrap %0d, frames with \
COUNT and F across it %0d, leader stops %0d (frames cut %0d), extra synchronizer cycle on %0d of \
%0d reference edges",
           u_mon_a.n_wraps, u_mon_b.n_wraps, n_wrap_locked, n_straddle, u_fmon.n_stops,
           u_fmon.n_cut, u_link.n_ref_meta, u_link.n_ref);
  if (test_name == "bench") return;
  if (acc_n == 0) fail("no accuracy sample after lock");
  if (u_mon_b.n_msg == 0) fail("no message timestamp checked on the follower");
  $display("FIGURE tsl_accuracy_%s %0d trace cycles (follower - leader from %0d to %0d over \
%0d samples after lock; limit 2 + %.2f uncompensated + %0d drift = %.2f; TSL_PERIOD %0d, \
%.0f ppm)",
           test_name, acc_max, acc_min_d, acc_max_d, acc_n, unc_skew, longint'(drift), acc_limit,
           period, ppm);
endtask

// Stops the leader after a frame k and checks the missing-frame declarations (doc/ts_link.rst,
// Lock and Microarchitecture, Lock and missing frames): TSL_LOST read 150 follower cycles before
// and 40 after each n x lim (n = 1 .. nmiss) from k's reference-edge latch (tsl_rx_probe:
// arrival + 3 periods): n - 1 before, n after; LOCKED below LOST_MAX, then SEARCH with REASON 1;
// SEARCH counts no more (one more limit). Then the leader restarts and the follower relocks.
task automatic missing_windows(longint lim, int unsigned nmiss);
  int k;
  time t0;
  logic [31:0] v;
  logic [31:0] st;
  acc_on = 0;
  leader_off();
  // leader_off returned after a frame ended on the leader side: the last one that arrived.
  k = u_rx.arr_t.size() - 1;
  while (next_k <= k) frame_check();
  if (m_state != ST_LOCKED) fail("missing: not locked when the leader stopped");
  t0 = u_rx.arr_t[k] + time'(3.0 * tb_ps);
  for (int unsigned n = 1; n <= nmiss; n++) begin
    time tb4 = t0 + time'((real'(n) * real'(lim) - 150.0) * tb_ps);
    time taf = t0 + time'((real'(n) * real'(lim) + 40.0) * tb_ps);
    if ($time > tb4) fail("missing: the check before a missing-frame limit came too late");
    #(tb4 - $time);
    rd(DB, A_TSL_LOST, v);
    if (v != m_lost + n - 1)
      fail($sformatf(
           "missing: TSL_LOST %0d 150 cycles before limit %0d, expected %0d", v, n, m_lost + n - 1
           ));
    #(taf - $time);
    rd(DB, A_TSL_LOST, v);
    rd(DB, A_TSL_STATUS, st);
    $display("%0t missing: limit %0d (%0d cycles): TSL_LOST %0d, TSL_STATUS %03h", $time, n,
             n * lim, v, st);
    if (v != m_lost + n)
      fail($sformatf(
           "missing: TSL_LOST %0d 40 cycles after limit %0d, expected %0d", v, n, m_lost + n));
    cov_event(tsl_coverage::EV_LOST);
    if (n < m_lost_max && st[1:0] != ST_LOCKED)
      fail($sformatf("missing: TSL_STATUS %08h after %0d missing frames", st, n));
    if (n >= m_lost_max && (st[1:0] != ST_SEARCH || st[11:10] != REASON_MISSING))
      fail($sformatf("missing: TSL_STATUS %08h after %0d missing frames", st, n));
  end
  m_lost += nmiss;
  if (nmiss >= m_lost_max) model_loss(REASON_MISSING);
  // SEARCH counts no more missing frames.
  #(time'(real'(lim) * tb_ps));
  rd(DB, A_TSL_LOST, v);
  if (v != m_lost) fail($sformatf("missing: TSL_LOST %0d in SEARCH, expected %0d", v, m_lost));
  next_k = u_rx.arr_t.size();
  m_good_known = 0;
  leader_on(period);
  until_locked(2, "leader restarted");
  follow(2);
endtask

// test_seqrep: folding of repeated HIT sequences of period 1 to 4 (doc/stream.rst, Repeat
// folding). Loops of P blocks (P = 1 to 4), each block ending in a discontinuity, give the
// HIT sequence p1 .. pP p1 .. once the first pass has inserted the pairs.
//  1. Clean periods, each loop alone in its message (retirement holds between loops for
//     longer than IDLE_CLOSE, all addresses in one 64 KiB slice so that every MISS is 5
//     bytes): the repeat records seen must be exactly those derived by hand from the rules
//     (run count N P - 1 - P for N taken back branches, N - 2 for period 1; a run of period 2
//     to 4 and count 1 written as a HIT; the count limits 1024 and 8192 splitting a run, the
//     next HIT opening the next run at once; for period 4 past the limit, the growth of the
//     new run from one to two bytes with the message full closing it; one loop of each of
//     periods 1 to 3 behind a chain of 3- and 5-byte MISS records so that its run opens in
//     the last byte and the next HIT closes the message by growth).
//  2. Broken sequences: loops with inner branches taken in patterns, traps (with privilege
//     changes) inside loops, bubbles and backpressure; the model checks every byte.
//  3. Message close inside a run: a hold in the middle of a loop (idle close), a flush
//     without SYNC while the loop retires, a flush with SYNC (the message closes before the
//     SYNC_END).
//  4. SYNC and OVERFLOW inside a run: periodic SYNC every 60 events, the output held in
//     bursts so that the SYNC's close stalls stage 4 and the buffer overflows.
//  5. Full closes at random places: many short loops of every period behind jumps of varied
//     MISS length, so that runs meet a full message when they grow (period 1 from 32 to 33,
//     periods 2 to 4 from 1 to 2) or when the next record does not fit behind them.
// Expected bytes come from ite_model (rules 1 to 3, limits, room) and pc_decoder; step 1 also
// compares against the hand-derived records, step 3 to 5 require the closes they aim at.

// Loop of p blocks of two instructions at b, 0x100 apart: block i jumps to block i + 1, the
// last branches back to b n times, then falls through to a block that jumps to nxt. Returns
// the fall-through block's address. Two instructions a block keep the branch apart from
// the last target, so that every MISS in one 64 KiB slice is 5 bytes, and give at most one
// discontinuity per cycle at RETIRE_WIDTH 2 (the compressor's rate).
function automatic bit [PC_W-1:0] seqrep_loop(bit [PC_W-1:0] b, int p, int n, bit [PC_W-1:0] nxt);
  int l;
  bit [PC_W-1:0] f;
  l = 2;
  for (int i = 0; i < p; i++) begin
    bit [PC_W-1:0] s;
    s = b + 64'(i) * 64'h100;
    if (i < p - 1) stim.def_block(s, l, ITYPE_JUMP, s + 64'h100, 100, -1);
    else stim.def_block(s, l, ITYPE_BR_T, b, 100, n);
  end
  f = b + 64'(p - 1) * 64'h100 + 64'(4 * l);
  stim.def_block(f, l, ITYPE_JUMP, nxt, 100, -1);
  return f;
endfunction

// Repeat records that a loop of period p with n back branches gives, alone in a message that
// does not fill: {p, count} as (p << 24) | count.
function automatic void seqrep_expect(int p, int n, ref int e[$]);
  int r;
  int lim;
  e.delete();
  r = (p == 1) ? n - 2 : n * p - 1 - p;
  lim = (p == 1) ? int'(IREC_REPEAT_LONG_MAX) : 1024;
  while (r >= lim) begin
    e.push_back((p << 24) | lim);
    r -= lim;
  end
  if (r >= 2 || (p == 1 && r == 1)) e.push_back((p << 24) | r);
endfunction

function automatic bit seqrep_same(int a[$], int b[$]);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

function automatic string seqrep_str(int e[$]);
  string s;
  s = "";
  foreach (e[i]) s = {s, $sformatf(" {P=%0d C=%0d}", e[i] >> 24, e[i] & 32'hF_FFFF)};
  return (s == "") ? " none" : s;
endfunction

// Runs retirement until the stim holds at stop (its visits-th time), then waits until every
// record is out.
task automatic seqrep_run_to(bit [PC_W-1:0] stop, int visits);
  stim.stop_pc = stop;
  stim.stop_visits = visits;
  stim.hold = 0;
  quiet = 0;
  wait_hold();
  drain(model.idle_close);
endtask

task automatic test_seqrep();
  bit [PC_W-1:0] a;
  bit [PC_W-1:0] base[$];
  int lp[$];
  int ln[$];
  int e[$];
  int idle;
  bit [PC_W-1:0] gl[$];
  int ga[3];
  int gb[3];
  int gn[3];
  // 1. clean periods, one loop per message ----------------------------------------------
  lp = '{1, 1, 2, 2, 3, 3, 4, 4, 2, 3, 4, 1};
  ln = '{4, 40, 2, 3, 2, 400, 2, 100, 600, 5, 300, 8300};
  // 12 + 6 (P - 1) + 3 ga + 5 gb = 32 bytes when the run {P, 1} of the growth loops opens
  ga = '{0, 3, 1};
  gb = '{4, 1, 1};
  gn = '{60, 20, 20};
  a = 64'h0000_0061_0000_0000;
  idle = $urandom_range(32, 8);
  start_epoch(0, idle, a, 0, 1);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 0;
  foreach (lp[k]) base.push_back(a + 64'(k + 1) * 64'h1000);
  // then one loop of period 1, 2 and 3 behind a chain of gb[g] jumps from two-instruction
  // blocks (5-byte MISS) and ga[g] from one-instruction blocks (3-byte MISS: the branch is
  // the last target): with the 5-byte MISS that enters the chain, the loop's P MISS and P
  // HIT, the run {P, 1} opens in the 32nd byte, and the next HIT closes the message by
  // growth (period 1: REPEAT from 32 to 33)
  for (int g = 0; g < 3; g++) begin
    bit [PC_W-1:0] c;
    gl.push_back(a + 64'hD000 + 64'(g) * 64'h800);
    c = gl[g] + 64'h400;
    base.push_back(c);
    for (int i = 0; i < gb[g] + ga[g]; i++) begin
      stim.def_block(c, (i < gb[g]) ? 2 : 1, ITYPE_JUMP,
                     (i == gb[g] + ga[g] - 1) ? gl[g] : c + 64'h40, 100, -1);
      c += 64'h40;
    end
  end
  base.push_back(a + 64'hF000);
  stim.def_block(a, 3, ITYPE_JUMP, base[0], 100, -1);
  foreach (lp[k]) void'(seqrep_loop(base[k], lp[k], ln[k], base[k+1]));
  for (int g = 0; g < 3; g++) void'(seqrep_loop(gl[g], g + 1, gn[g], base[lp.size()+g+1]));
  stim.def_block(base[lp.size()+3], int'(RETIRE_WIDTH), ITYPE_JUMP, a, 100, -1);
  ready_pct = 100;
  // the preamble up to the first loop
  seqrep_run_to(base[0], 1);
  foreach (lp[k]) begin
    int g;
    g = model.n_fold_grow[4];
    fold_log.delete();
    seqrep_run_to(base[k+1], 1);
    seqrep_expect(lp[k], ln[k], e);
    // period 4 past the limit: the message holds 5 MISS, 4 HIT and SEQ_REPEAT(4, 1024) (31
    // bytes); the next HIT opens {4, 1} in the last byte, the one after it would grow the
    // run to two bytes and closes the message; the new message writes 4 HITs, then a run
    if (lp[k] == 4 && ln[k] * 4 - 5 > 1024) begin
      e.delete();
      e.push_back((4 << 24) | 1024);
      e.push_back((4 << 24) | (ln[k] * 4 - 1 - 1029 - 4));
      if (model.n_fold_grow[4] != g + 1)
        fail($sformatf(
             "loop of period 4, %0d iterations: %0d growth closes, expected 1",
             ln[k],
             model.n_fold_grow[4] - g
             ));
    end
    if (!seqrep_same(fold_log, e))
      fail({
           $sformatf("loop of period %0d with %0d back branches: repeat records", lp[k], ln[k]),
           seqrep_str(fold_log),
           ", derived from doc/stream.rst (Repeat folding)",
           seqrep_str(e)
           });
  end
  for (int g = 0; g < 3; g++) begin
    int p;
    int n0;
    p = g + 1;
    n0 = model.n_fold_grow[p];
    fold_log.delete();
    seqrep_run_to(base[lp.size()+g+1], 1);
    // the joining HIT opens the next message; there P HITs are written, then the run
    e.delete();
    if (p == 1) begin
      e.push_back((1 << 24) | 32);
      e.push_back((1 << 24) | (gn[g] - 35));
    end else e.push_back((p << 24) | (gn[g] * p - 2 * p - 2));
    if (model.n_fold_grow[p] != n0 + 1)
      fail($sformatf(
           "loop of period %0d with the run opening in the last byte: %0d growth closes",
           p,
           model.n_fold_grow[p] - n0
           ));
    if (!seqrep_same(fold_log, e))
      fail({
           $sformatf("loop of period %0d with a growth close: repeat records", p),
           seqrep_str(fold_log),
           ", derived from doc/stream.rst (Repeat folding, Room in the message)",
           seqrep_str(e)
           });
  end
  end_epoch();
  for (int p = 2; p <= 4; p++)
    if (model.n_fold_limit[p] < 1) fail($sformatf("no SEQ_REPEAT of 1024 at period %0d", p));
  if (model.n_fold_after_limit[1] < 1 || model.n_fold_after_limit[2] < 1)
    fail("no run continued past its count limit");
  // 2. broken sequences -------------------------------------------------------------------
  a = 64'h0000_0062_0000_0000;
  start_epoch(0, $urandom_range(64, 8), a);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 0;
  begin
    bit [PC_W-1:0] x;
    x = a + 64'h1_0000;
    stim.def_block(a, 2, ITYPE_JUMP, x, 100, -1);
    for (int j = 0; j < 40; j++) begin
      int p;
      bit [PC_W-1:0] nx;
      p = $urandom_range(4, 1);
      nx = x + 64'h1_0000;
      // blocks 0 .. p-1; an inner block of the body branches over a side block that
      // joins the next one (taken iters times, then falls through once)
      for (int i = 0; i < p; i++) begin
        bit [PC_W-1:0] s;
        s = x + 64'(i) * 64'h100;
        if (i == p - 1)
          stim.def_block(s, int'(RETIRE_WIDTH), ITYPE_BR_T, x, 100, $urandom_range(300, 20));
        else if ($urandom_range(1) == 0)
          stim.def_block(s, int'(RETIRE_WIDTH), ITYPE_JUMP, s + 64'h100, 100, -1);
        else begin
          stim.def_block(s, int'(RETIRE_WIDTH), ITYPE_BR_T, s + 64'h100, 100, $urandom_range(6, 0));
          stim.def_block(s + 64'(4 * RETIRE_WIDTH), 1, ITYPE_JUMP, s + 64'h100, 100, -1);
        end
      end
      stim.def_block(x + 64'(p - 1) * 64'h100 + 64'(4 * RETIRE_WIDTH), 1, ITYPE_JUMP, nx, 100, -1);
      x = nx;
    end
    stim.def_block(x, 2, ITYPE_JUMP, a, 100, -1);
  end
  ready_pct = 100;
  wait_cycles(8000 * scale);
  // traps inside the loops (a handler changes the privilege), bubbles, backpressure
  stim.p_trap = 4;
  stim.p_bubble = 20;
  run_random(10000 * scale);
  stim.p_trap = 0;
  stim.p_bubble = 0;
  ready_pct = 100;
  wait_cycles(4000 * scale);
  end_epoch();
  for (int p = 2; p <= 4; p++)
    if (model.n_fold_recs[p] < 1) fail($sformatf("no SEQ_REPEAT of period %0d", p));
  // 3. idle close and flush inside a run ---------------------------------------------------
  a = 64'h0000_0063_0000_0000;
  idle = $urandom_range(24, 8);
  start_epoch(0, idle, a, 0, 1);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 0;
  base.delete();
  for (int k = 0; k <= 4; k++) base.push_back(a + 64'(k + 1) * 64'h1000);
  stim.def_block(a, 3, ITYPE_JUMP, base[0], 100, -1);
  for (int k = 0; k < 4; k++) void'(seqrep_loop(base[k], k + 1, 400, base[k+1]));
  stim.def_block(base[4], int'(RETIRE_WIDTH), ITYPE_JUMP, a, 100, -1);
  ready_pct = 100;
  seqrep_run_to(base[0], 1);
  for (int k = 0; k < 4; k++) begin
    int n0[3];
    n0[0] = model.n_close_run[1][k+1];
    n0[1] = model.n_close_run[2][k+1];
    n0[2] = model.n_close_run[3][k+1];
    // hold at the loop head on its 60th pass to 90th pass: the open message closes idle
    seqrep_run_to(base[k], $urandom_range(90, 60));
    wait_cycles(idle + 20);
    stim.hold = 0;
    wait_cycles($urandom_range(120, 60));
    // flush without SYNC while the loop retires, then with SYNC
    flush_gap(0, 0);
    wait_cycles($urandom_range(120, 60));
    do_flush(1);
    seqrep_run_to(base[k+1], 1);
    if (model.n_close_run[1][k+1] == n0[0])
      fail($sformatf("no idle close with a run of period %0d open", k + 1));
    if (model.n_close_run[2][k+1] == n0[1])
      fail($sformatf("no flush close with a run of period %0d open", k + 1));
    if (model.n_close_run[3][k+1] == n0[2])
      fail($sformatf("no close before a SYNC with a run of period %0d open", k + 1));
  end
  end_epoch();
  // 4. SYNC and OVERFLOW inside a run --------------------------------------------------
  a = 64'h0000_0064_0000_0000;
  start_epoch(60, $urandom_range(32, 8), a);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 0;
  base.delete();
  for (int k = 0; k <= 4; k++) base.push_back(a + 64'(k + 1) * 64'h1000);
  stim.def_block(a, 3, ITYPE_JUMP, base[0], 100, -1);
  for (int k = 0; k < 4; k++) void'(seqrep_loop(base[k], k + 1, 150, base[k+1]));
  stim.def_block(base[4], int'(RETIRE_WIDTH), ITYPE_JUMP, a, 100, -1);
  for (int i = 0; i < 8 * scale; i++) begin
    ready_pct = 0;
    wait_cycles($urandom_range(300, 40));
    ready_pct = 100;
    wait_cycles($urandom_range(600, 300));
  end
  end_epoch();
  if (model.n_ovf_msgs < 1) fail("no OVERFLOW in the SYNC and OVERFLOW step");
  begin
    int ns;
    int no;
    ns = 0;
    no = 0;
    for (int p = 1; p <= 4; p++) begin
      ns += model.n_close_run[3][p];
      no += model.n_close_run[4][p];
    end
    if (ns < 1) fail("no close before a SYNC with a run open");
    if (no < 1) fail("no close before an OVERFLOW with a run open");
  end
  // 5. full closes: growth and records that do not fit behind the run ------------------------
  a = 64'h0000_0065_0000_0000;
  start_epoch(0, 200, a);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 0;
  begin
    bit [PC_W-1:0] x;
    x = a + 64'h100;
    stim.def_block(a, 2, ITYPE_JUMP, x, 100, -1);
    for (int j = 0; j < 1600; j++) begin
      bit [PC_W-1:0] t;
      int p;
      int sel;
      // periods 1 and 2 grow in fewer positions of a message: three times as many loops
      p = (j % 8 < 6) ? (j % 8) / 3 + 1 : (j % 8) - 3;
      sel = $urandom_range(2);
      t = x + 64'h10;
      if (sel == 0) t += 64'($urandom_range(16'h3FFF, 1)) << 2;
      else if (sel == 1) t += 64'($urandom_range(32'h3FFF_FFFF, 16'hFFFF)) << 2;
      else t += {32'($urandom_range(255, 1)), 32'h0} + 64'($urandom()) & ~64'h3;
      stim.def_block(x, 1, ITYPE_JUMP, t, 100, -1);
      void'(seqrep_loop(
        t, p, (p == 1) ? $urandom_range(40, 34) : $urandom_range(4, 2), t + 64'h1000
      ));
      x = t + 64'h1000;
    end
    stim.def_block(x, 1, ITYPE_JUMP, a, 100, -1);
    ready_pct = 100;
    seqrep_run_to(x, 1);
  end
  end_epoch();
  if (model.n_ovf_msgs != 0) fail("an OVERFLOW in the full-close step");
  for (int p = 1; p <= 4; p++)
    $display(
      "[seqrep] full-close step, period %0d: %0d repeat records, %0d growth closes, %0d %s",
      p,
      model.n_fold_recs[p],
      model.n_fold_grow[p],
      model.n_close_run[0][p],
      "full closes with the run open"
    );
  if (model.n_fold_grow[1] + model.n_fold_grow[2] + model.n_fold_grow[3] + model.n_fold_grow[4] < 1)
    fail("no growth close in the full-close step");
  if (model.n_close_run[0][2] + model.n_close_run[0][3] + model.n_close_run[0][4] < 1)
    fail("no full close with a run of period 2 to 4 open");
endtask

// test_repeat: REPEAT limits. Self loops whose branch is taken 8194, 8195, 8196, 8227, 8228
// and 16387 times give HIT runs that reach 8192 more occurrences exactly, pass it by one, by
// a short and by a long REPEAT, and twice: the REPEAT of 8192 is emitted at once and the next
// identical HIT opens a new period-1 run (doc/stream.rst, Repeat folding: When a run closes;
// a REPEAT follows the REPEAT of 8192). Then 400 loops of 34 to 40 iterations behind jumps of
// varied length (MISS records of 1 to 17 bytes), so that some runs meet a message with one
// payload byte free when their REPEAT must grow from one byte to two: the message closes and
// the HIT opens the next one. One iteration per cycle (the compressor's rate), no periodic
// SYNC, no traps.
task automatic test_repeat();
  bit [PC_W-1:0] a;
  bit [PC_W-1:0] x;
  int unsigned iters[6];
  int l;
  iters = '{8194, 8195, 8196, 8227, 8228, 16387};
  l = int'(RETIRE_WIDTH);
  a = 64'h0000_0050_0000_0000;
  start_epoch(0, 200, a);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 0;
  x = a;
  foreach (iters[i]) begin
    stim.def_block(x, l, ITYPE_BR_T, x, 100, int'(iters[i]));
    x += 64'(4 * l);
  end
  for (int j = 0; j < 400; j++) begin
    bit [PC_W-1:0] t;
    int len;
    int sel;
    len = $urandom_range(3, 1);
    sel = $urandom_range(2);
    t = x + 64'(4 * len);
    if (sel == 0) t += 64'($urandom_range(16'h3FFF, 1)) << 2;
    else if (sel == 1) t += 64'($urandom_range(32'h3FFF_FFFF, 16'hFFFF)) << 2;
    else t += {32'($urandom_range(255, 1)), 32'h0} + 64'($urandom()) & ~64'h3;
    stim.def_block(x, len, ITYPE_JUMP, t, 100, -1);
    stim.def_block(t, l, ITYPE_BR_T, t, 100, $urandom_range(40, 34));
    x = t + 64'(4 * l);
  end
  stim.def_block(x, 1, ITYPE_JUMP, a, 100, -1);
  ready_pct = 100;
  wait_cycles(75000 * scale);
  end_epoch();
  if (model.n_ovf_msgs != 0) fail("an OVERFLOW in a test that expects none");
  if (model.n_rep_8192 < 7)
    fail($sformatf("%0d REPEAT records of 8192, expected at least 7", model.n_rep_8192));
  if (model.n_hit_after_8192 < 5)
    fail($sformatf(
         "%0d HITs continuing a run closed at 8192, expected at least 5", model.n_hit_after_8192));
  if (model.n_rep_grow < 1) fail("no message closed by the REPEAT growth rule");
endtask

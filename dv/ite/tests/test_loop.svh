// test_loop: loops repeated many times give HIT runs folded into REPEAT (short and long
// forms, past 8192 occurrences); a two-block loop alternates two HITs; then random code.
// Periodic SYNC is off so that runs are not cut. The tight loop is one instruction long at
// one retirement per cycle and two instructions long at two, so that it gives one event
// per cycle at most: the compressor's rate (more would overflow, see test_overflow).
task automatic test_loop();
  bit [PC_W-1:0] a;
  bit [PC_W-1:0] c;
  int l;
  a = 64'h0000_0040_1000_0000;
  l = int'(RETIRE_WIDTH);
  c = a + 16 + 64'(4 * l);
  start_epoch(0, $urandom_range(64, 8), a);
  stim.p_bubble = 10;
  stim.p_trap = 0;
  stim.p_hole = 0;
  // 4-instruction loop, 3000 iterations, then the tight loop, 10000 iterations
  stim.def_block(a, 4, ITYPE_BR_T, a, 100, 3000);
  stim.def_block(a + 16, l, ITYPE_BR_T, a + 16, 100, 10000);
  // two-block loop: block C jumps to D, D branches back to C 500 times
  stim.def_block(c, 3, ITYPE_JUMP, a + 64'h100, 100, -1);
  stim.def_block(a + 64'h100, 2, ITYPE_BR_T, c, 100, 500);
  stim.def_block(a + 64'h108, 1, ITYPE_JUMP, a, 100, -1);
  ready_pct = 100;
  wait_cycles(30000 * scale);
  // with bubbles and backpressure the runs cross idle closes and full messages
  stim.p_bubble = 40;
  ready_pct = 60;
  wait_cycles(20000 * scale);
  stim.p_trap = 5;
  run_random(5000 * scale);
  end_epoch();
endtask

// test_filt_ss: start and stop points (doc/filter.rst, Start and stop points; Cases). A loop
// of eight instructions at a, with bubbles and holes so that two neighbouring instructions
// retire in one cycle in either slot order over the iterations; one epoch per case: start
// only, stop only, START == STOP, start then stop on neighbours, stop then start on
// neighbours (an off/on pair with no instruction between), start at the loop's branch,
// stop then start with traps.
task automatic test_filt_ss();
  bit [PC_W-1:0] a;
  int st[7] = '{8, -1, 12, 8, 12, 28, 16};
  int sp[7] = '{-1, 20, 12, 12, 8, 4, 12};
  filt_used = 1;
  a = 64'h0000_0000_8000_1000;
  for (int c = 0; c < 7; c++) begin
    reset_filters();
    pf_ssc = {(sp[c] >= 0), (st[c] >= 0)};
    pf_start = a + 64'((st[c] >= 0) ? st[c] : 0);
    pf_stop = a + 64'((sp[c] >= 0) ? sp[c] : 0);
    start_epoch($urandom_range(100, 0), $urandom_range(64, 4), a);
    stim.p_trap = (c == 6) ? 40 : 0;
    stim.p_bubble = $urandom_range(40, 10);
    stim.p_hole = 10;
    stim.def_block(a, 8, ITYPE_BR_T, a, 100, 600);
    run_random(5000 * scale);
    end_epoch();
  end
  filt_used = 0;
  reset_filters();
endtask

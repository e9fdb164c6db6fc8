// test_forced: mode changes with a small BTE_MODE_BOUND (0 to 6) against traffic that keeps a
// data burst open almost always (long bursts, W and R stalls, interleaved reads): changes are
// forced, the marker says so, and data capture stays on so that every beat decodes in
// whichever mode it falls.
task automatic test_forced();
  bit [2:0] m;
  start_epoch();
  ag.len_max = 63;
  ag.interleave = 1;
  ag.w_stall_pct = 30;
  ag.rready_stall_pct = 30;
  ag.resp_dly_min = 0;
  ag.resp_dly_max = 3;
  ready_pct = 95;
  set_bound($urandom_range(0, 6));
  enable(BMODE_BT, 1);
  ag.start(200 * scale);
  m = BMODE_BT;
  for (int i = 0; i < 24 * scale && !ag.all_done(); i++) begin
    bit [2:0] n;
    wait_cycles($urandom_range(20, 120));
    if (i % 4 == 3) set_bound($urandom_range(0, 6));
    do n = 3'($urandom_range(BMODE_FC, BMODE_MT)); while (n == m);
    set_mode(n, 1);
    m = n;
  end
  ag.wait_done();
  finish();
  if (model.n_forced == 0) fail("no forced mode change");
endtask

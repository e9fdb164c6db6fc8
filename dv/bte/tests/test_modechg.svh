// test_modechg: on-the-fly mode changes between every pair of enabled modes while bursts of
// several IDs are outstanding (long bursts, slow data channels, interleaved reads): the MODE
// marker must fall at the first cycle with no data burst partly delivered, and every
// transaction decodes whole across the change (addresses in one mode, data in another).
task automatic test_modechg();
  bit [2:0] m;
  start_epoch();
  ag.len_max = 31;
  ag.interleave = 1;
  ag.wready_stall_pct = 40;
  ag.r_stall_pct = 40;
  ready_pct = 90;
  enable(BMODE_FT, 1);
  ag.start(400 * scale);
  m = BMODE_FT;
  for (int i = 0; i < 30 * scale && !ag.all_done(); i++) begin
    bit [2:0] n;
    wait_cycles($urandom_range(30, 250));
    do n = 3'($urandom_range(BMODE_FC, BMODE_MT)); while (n == m);
    set_mode(n, 1);
    m = n;
  end
  ag.wait_done();
  finish();
  if (model.n_mode == 0) fail("no MODE marker");
endtask

// test_covfill: the cover points of the encoder bench that the random tests leave to chance
// (doc/testplan.rst, Bus trace encoder). (1) Every ordered pair of enabled modes, changed
// with a small BTE_MODE_BOUND under traffic that keeps a data burst open almost always, so
// that most changes are forced. (2) Data differences of every size: constant data, changed
// between phases by one bit of each byte position, so that each change has a difference of
// exactly that many bytes. (3) Address differences of three bytes: random addresses within
// 16 MiB. Every message and transaction is checked as in every epoch.
task automatic test_covfill();
  // (1) forced changes between every pair of enabled modes
  start_epoch();
  ag.len_max = 63;
  ag.interleave = 1;
  ag.w_stall_pct = 30;
  ag.rready_stall_pct = 30;
  ag.resp_dly_min = 0;
  ag.resp_dly_max = 3;
  ready_pct = 95;
  set_bound(0);
  enable(BMODE_FC, 1);
  ag.start(100000);
  for (int a = BMODE_FC; a <= BMODE_MT; a++) begin
    for (int b = BMODE_FC; b <= BMODE_MT; b++) begin
      if (a == b) continue;
      wait_cycles($urandom_range(30, 60));
      set_mode(3'(a), 1);
      wait_cycles($urandom_range(30, 60));
      set_mode(3'(b), 1);
    end
  end
  ag.drain();
  finish();
  if (model.n_forced == 0) fail("no forced mode change");
  // (2) data differences of 0 to 8 bytes, (3) address differences of three bytes
  start_epoch();
  ag.pattern = axi_tap_agent::PAT_CONST;
  ag.seq_pct = 0;
  ag.near_pct = 0;
  ag.addr_mask = 40'hFF_FFFF;
  enable(BMODE_MT, 1);
  for (int n = 0; n <= 8; n++) begin
    ag.data_const = 64'h0;
    ag.run(4);
    ag.data_const = (n == 0) ? 64'h0 : 64'h1 << (8 * (n - 1));
    ag.run(4);
  end
  finish();
  ag.addr_mask = '1;
  ag.pattern = axi_tap_agent::PAT_RANDOM;
endtask

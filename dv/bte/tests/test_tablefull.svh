// test_tablefull: more reads and writes in flight than MAX_OUTSTANDING (slow responses): the
// tracker marks the excess untracked, tracks again once its untracked ones are done, and the
// stream carries the marks; every transaction still decodes by ID.
task automatic test_tablefull();
  for (int pass = 0; pass < 2; pass++) begin
    start_epoch();
    ag.max_rd = MAX_OUTSTANDING + 6;
    ag.max_wr = MAX_OUTSTANDING + 6;
    ag.len_max = 3;
    ag.id_bits = 6;
    ag.resp_dly_min = 20;
    ag.resp_dly_max = 90;
    ag.idle_pct = 0;
    ag.aw_stall_pct = 0;
    ag.ar_stall_pct = 0;
    ag.awready_stall_pct = 0;
    ag.arready_stall_pct = 0;
    ready_pct = 100;
    enable(pass == 0 ? BMODE_MT : BMODE_BT, pass[0]);
    ag.run(200 * scale);
    finish();
    if (sb.n_untracked[0] == 0 || sb.n_untracked[1] == 0) fail("no untracked transaction");
  end
endtask

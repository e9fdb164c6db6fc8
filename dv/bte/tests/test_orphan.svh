// test_orphan: B responses and R beats with no request, injected between legal traffic: the
// tracker flags each as an orphan, the stream marks it, the decoder sees a response with no
// open transaction, and the legal transactions around it are unaffected.
task automatic test_orphan();
  bit [2:0] modes[3] = '{BMODE_FC, BMODE_BT, BMODE_MT};
  foreach (modes[p]) begin
    start_epoch();
    orphan_ok <= 1'b1;
    ag.max_rd = (MAX_OUTSTANDING > 4) ? 4 : MAX_OUTSTANDING;
    ag.max_wr = (MAX_OUTSTANDING > 4) ? 4 : MAX_OUTSTANDING;
    enable(modes[p], p == 2);
    ag.start(120 * scale);
    for (int i = 0; i < 8; i++) begin
      wait_cycles($urandom_range(20, 80));
      ag.inject_orphan(i[0]);
    end
    ag.wait_done();
    finish();
    orphan_ok <= 1'b0;
    if (sb.n_orphan[0] == 0 || sb.n_orphan[1] == 0) fail("no orphan seen");
  end
endtask

// test_bfilt_ovf: overflow restarts with the filter in effect (doc/filter.rst, Mode changes,
// overflow restarts and flushes): the link held back under dense traffic so that whole tap
// cycles are dropped, mode changes and flushes inside the dropped periods; the pass bits are
// cleared at the restart (no beat of a transaction whose address was dropped or written
// before the overflow follows), the model checks the count and every byte after the SYNC.
task automatic test_bfilt_ovf();
  for (int ep = 0; ep < 3; ep++) begin
    bit [2:0] m;
    start_epoch();
    ag.addr_mask = 40'hFFFF;
    ag.len_max = 15;
    ag.aw_stall_pct = 0;
    ag.w_stall_pct = 0;
    ag.ar_stall_pct = 0;
    ag.idle_pct = 10;
    ag.w_first_pct = 30;
    rand_addr_filt(16);
    m = BMODE_FC;
    enable(m, 1);
    ag.start(500 * scale);
    for (int i = 0; i < 6; i++) begin
      bit [2:0] n;
      ready_pct = 0;
      wait_cycles($urandom_range(40, 250));
      do n = 3'($urandom_range(BMODE_FC, BMODE_MT)); while (n == m);
      set_mode(n, 1);
      m = n;
      if (i % 3 == 2) begin
        ready_pct = 5;
        do_flush($urandom_range(1));
      end
      ready_pct = (i % 2 == 0) ? 5 : 100;
      wait_cycles($urandom_range(100, 300));
    end
    ready_pct = 100;
    ag.wait_done();
    finish(0);
    compare_decoded(0);
    check_filt_regs();
    if (model.n_ovf == 0) fail("no overflow");
  end
endtask

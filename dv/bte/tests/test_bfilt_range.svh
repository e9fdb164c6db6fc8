// test_bfilt_range: the address ranges of the bus filter (doc/filter.rst, Bus encoder):
// random ranges enabled for AW, AR or both, include or exclude, over addresses in a 64 KB
// window, in every enabled mode, with data before its address (w_first), interleaved reads
// and on-the-fly mode changes; the model checks every byte (removed channels, pass bits of
// the responses, the write-data order and its XMARK field, the SYNC flag f), the decoded
// transactions are compared with the agent's record.
task automatic test_bfilt_range();
  for (int ep = 0; ep < 5; ep++) begin
    bit [2:0] m;
    start_epoch();
    ag.addr_mask = 40'hFFFF;
    ag.seq_pct = 20;
    ag.near_pct = 20;
    ag.w_first_pct = 30;
    ag.interleave = (ep % 2);
    rand_addr_filt(16);
    m = 3'($urandom_range(BMODE_FC, BMODE_MT));
    enable(m, 1);
    ag.start(300 * scale);
    for (int i = 0; i < 6 && !ag.all_done(); i++) begin
      bit [2:0] n;
      wait_cycles($urandom_range(60, 300));
      do n = 3'($urandom_range(BMODE_FC, BMODE_MT)); while (n == m);
      set_mode(n, 1);
      m = n;
    end
    ag.wait_done();
    finish(0);
    compare_decoded(0);
    check_filt_regs();
  end
endtask

// test_flushlat: the flush's place in the stream, directed: a pulse on flush.req in cycle f
// sets a pending flush, taken by the next cycle decoded (doc/bte.rst, Flush), so a tap cycle
// in f + 1 is after the flush and its records follow the flush-flagged message. Every cycle
// carries a handshake (full-signal cycle timing records each one), flushes with and without
// SYNC, at the latency the specification states.
task automatic test_flushlat();
  start_epoch();
  ag.aw_stall_pct = 0;
  ag.ar_stall_pct = 0;
  ag.awready_stall_pct = 0;
  ag.arready_stall_pct = 0;
  ag.len_max = 0;
  ag.rd_pct = 100;
  enable(BMODE_FC, 0);
  ag.start(2000);
  for (int i = 0; i < 8; i++) begin
    wait_cycles($urandom_range(40, 90));
    do_flush(i[0]);
  end
  ag.wait_done();
  ag.rd_pct = 50;
  finish();
endtask

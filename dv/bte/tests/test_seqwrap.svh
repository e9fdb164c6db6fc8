// test_seqwrap: a write whose response is held back while many later writes complete. Every
// write has its address before its data, so each waits in the tracker for its burst under an
// AW sequence number (SEQ_W bits); while the held write is outstanding the later writes wrap
// that number more than once. Each write's byte count, ID and completion must still be its
// own (doc/axi_tracker.rst): the tracker may match a burst to the one waiting write with its
// sequence number only, never to one whose burst has already arrived. The later writes use
// other IDs, so that AXI4's per-ID response order never holds them behind the held one.
task automatic test_seqwrap();
  start_epoch();
  ag.rd_pct = 0;
  ag.w_first_pct = 0;
  ag.err_pct = 0;
  ag.idle_pct = 0;
  ag.len_max = 3;
  enable(BMODE_MT, 0);
  for (int r = 0; r < 3; r++) begin
    // the held write: its response comes 4000 cycles after its last beat
    ag.id_base = 0;
    ag.id_bits = 1;
    ag.resp_dly_min = 4000;
    ag.resp_dly_max = 4000;
    ag.start(1);
    while (ag.in_flight_wr() == 0) wait_cycles(1);
    // 80 later writes, at most MAX_OUTSTANDING - 1 in flight beside it, short responses
    ag.id_base = 8;
    ag.id_bits = 4;
    ag.resp_dly_min = 1;
    ag.resp_dly_max = 4;
    ag.start(80);
    ag.wait_done();
  end
  finish();
endtask

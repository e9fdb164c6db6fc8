// test_overflow: the message link held back (ready low for long stretches) under dense
// full-signal traffic with random data: the encoder drops whole tap cycles, then writes
// PKT_OVERFLOW with the count of dropped records, a SYNC and the restart cycle's records;
// the model checks the count and restarts its coders at that cycle. Repeated, then recovery
// at full speed.
task automatic test_overflow();
  start_epoch();
  ag.len_max = 15;
  ag.aw_stall_pct = 0;
  ag.w_stall_pct = 0;
  ag.ar_stall_pct = 0;
  ag.wready_stall_pct = 5;
  ag.rready_stall_pct = 5;
  ag.seq_pct = 0;
  ag.near_pct = 0;
  enable(BMODE_FC, 1);
  ag.start(600 * scale);
  for (int i = 0; i < 6; i++) begin
    ready_pct = 0;
    wait_cycles($urandom_range(40, 300));
    ready_pct = (i % 2 == 0) ? 5 : 100;
    wait_cycles($urandom_range(100, 400));
  end
  ready_pct = 100;
  ag.wait_done();
  finish(0);
  compare_decoded(0);
  if (model.n_ovf == 0) fail("no overflow");
endtask

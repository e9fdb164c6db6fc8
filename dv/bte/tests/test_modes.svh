// test_modes: each resolution mode alone (+MODE=n for one), data capture on and off, random
// traffic of every burst type with backpressure and error responses, a flush with and one
// without SYNC while the port is busy; every message against the model, every decoded
// transaction against the agent's record.
task automatic test_modes();
  int unsigned only;
  if (!$value$plusargs("MODE=%d", only)) only = 0;
  for (int m = BMODE_FC; m <= BMODE_MT; m++) begin
    if (only != 0 && m != int'(only)) continue;
    for (int dc = 0; dc < 2; dc++) begin
      start_epoch();
      ag.len_max = 15;
      ready_pct = 90;
      enable(3'(m), dc[0]);
      ag.start(150 * scale);
      wait_cycles(300);
      do_flush(1);
      wait_cycles(200);
      do_flush(0);
      ag.wait_done();
      finish();
    end
  end
endtask

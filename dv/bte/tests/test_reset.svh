// test_reset: the tracer is reset while the port is busy and messages are in flight; after
// the reset the registers read their reset values, and an epoch enabled on the idle port
// traces exactly.
task automatic test_reset();
  for (int i = 0; i < 3; i++) begin
    start_epoch();
    ag.len_max = 15;
    ready_pct = 60;
    enable(3'($urandom_range(BMODE_FC, BMODE_MT)), 1);
    ag.start(400 * scale);
    wait_cycles($urandom_range(200, 900));
    start_epoch(1);
    enable(3'($urandom_range(BMODE_FC, BMODE_MT)), i[0]);
    ag.run(100 * scale);
    finish();
  end
endtask

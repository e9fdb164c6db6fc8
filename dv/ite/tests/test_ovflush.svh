// test_ovflush: a flush arrives while the record buffer is full and events are dropped
// (msg.ready held low): it completes after the OVERFLOW message and, with SYNC, emits no
// SYNC_END (no SYNC_START since the OVERFLOW); the next retired instruction gets the
// SYNC_START. Interface flushes arrive with retirement running up to the request; register
// flushes with retirement quiet from the write on. Retirement stays quiet until the flush
// completes. The code is a ring of three-instruction blocks that all miss (miss_ring), with no
// traps: no event is pending at the end of the cycle in which the overflow begins, so the
// count does not depend on how that event is treated (test_overflow covers it).
task automatic test_ovflush();
  int nf;
  int ne;
  start_epoch(0, $urandom_range(32, 8), 64'h0000_0300_0000_0000, 0, 1);
  miss_ring(64'h0000_0300_0000_0000);
  stim.p_trap = 0;
  stim.p_bubble = 0;
  quiet = 0;
  nf = 0;
  for (int i = 0; i < 8; i++) begin
    ready_pct = 100;
    wait_cycles($urandom_range(200, 50));
    ready_pct = 0;
    wait_cycles($urandom_range(300, 100));
    ne = model.n_sync_end;
    ready_release = $urandom_range(40, 12);
    if (i % 4 < 2) begin
      // interface flush: slots retire up to the cycle before the req pulse
      fl_quiet_after = 1;
      flush_gap(1'(i % 2 == 0), 1);
      fl_quiet_after = 0;
    end else begin
      quiet = 1;
      model.flush(1'(i % 2 == 0));
      reg_write(ITE_FLUSH, {30'd0, 1'(i % 2 == 0), 1'b1});
      wait_reg_flush_done();
    end
    nf++;
    // the dropped events are still expected until the SYNC_START: no drain here
    if (model.n_ovf_msgs != i + 1)
      fail($sformatf("round %0d: %0d OVERFLOW messages, expected %0d", i, model.n_ovf_msgs, i + 1));
    if (model.n_ovf_flush != nf)
      fail($sformatf(
           "round %0d: %0d flushes completed inside an overflow, expected %0d",
           i,
           model.n_ovf_flush,
           nf
           ));
    if (model.n_sync_end != ne) fail($sformatf("round %0d: SYNC_END after an OVERFLOW", i));
    quiet = 0;
  end
  wait_cycles(200);
  end_epoch();
endtask

// test_flushtrap: a trap slot still waits for its handler when a flush with SYNC arrives:
// the encoder emits it as a TRAP with nh = 7 (handler unknown) ahead of the SYNC_END, and the
// handler's first instruction gets the restarting SYNC_START. Exceptions and interrupts, the
// trap in either slot, a trap slot that is the target of a taken discontinuity, flushes
// through idl_flush_if and through ITE_FLUSH, with the output ready or held during the flush.
// Every flush here must give one TRAP with nh = 7.
task automatic test_flushtrap();
  int n;
  start_epoch($urandom_range(300, 50), $urandom_range(64, 8), 64'h0000_0000_0050_0000);
  stim.p_trap = 5;
  stim.p_bubble = 30;
  n = 0;
  for (int i = 0; i < 24; i++) begin
    ready_pct = 100;
    wait_cycles($urandom_range(300, 50));
    if (i % 4 == 1) stim.force_trap = 1;
    else stim.trap_next = 1;
    stim.stop_at_trap = 1;
    wait_hold();
    if (i % 3 == 2) begin
      ready_pct = 0;
      ready_release = $urandom_range(40, 10);
    end
    if (i % 5 == 4) begin
      reg_flush(1);
      wait_reg_flush_done();
    end else begin
      do_flush(1);
    end
    n++;
    stim.hold = 0;
  end
  drain(model.idle_close);
  if (model.n_ovf_msgs != 0) fail("an OVERFLOW in a test that expects none");
  if (model.n_trap_unknown != n)
    fail($sformatf(
         "%0d TRAP records with nh = 7 for %0d flushes with a trap pending", model.n_trap_unknown, n
         ));
  end_epoch();
endtask

// test_noend: a SYNC_END is emitted only if a SYNC_START was emitted since the last enable,
// OVERFLOW or SYNC_END. Flushes with SYNC right after enable with nothing retired, after
// only a trap slot, right after another SYNC_END, after a disable (which itself flushes with
// SYNC) and enable, and after an OVERFLOW before the next retired instruction give a flush
// marker and no SYNC_END; a flush with SYNC or a disable after retirement gives one. The
// model fails on any SYNC_END it does not expect; the counts are checked as well.
task automatic test_noend();
  int ne;
  int nm;
  int no;
  start_epoch(0, 32, 64'h0000_0000_0070_0000, 0, 1);
  miss_ring(64'h0000_0000_0070_0000);
  stim.p_trap = 0;
  // right after enable
  do_flush(1);
  reg_flush(1);
  wait_reg_flush_done();
  // after only a trap slot (it precedes the first retired instruction: discarded)
  stim.trap_next = 1;
  stim.stop_at_trap = 1;
  quiet = 0;
  wait_hold();
  do_flush(1);
  if (model.n_sync_end != 0 || model.n_marker != 3)
    fail($sformatf(
         "after enable: %0d SYNC_END, %0d flush markers (expected 0 and 3)",
         model.n_sync_end,
         model.n_marker
         ));
  stim.hold = 0;
  // after retirement, then again right after the SYNC_END
  wait_cycles(200);
  do_flush(1);
  do_flush(1);
  reg_flush(1);
  wait_reg_flush_done();
  drain(model.idle_close);
  if (model.n_sync_end != 1 || model.n_marker != 5)
    fail($sformatf(
         "after a SYNC_END: %0d SYNC_END, %0d flush markers (expected 1 and 5)",
         model.n_sync_end,
         model.n_marker
         ));
  // clearing EN flushes with SYNC (a SYNC_END after retirement); after the enable that
  // follows, with nothing retired, neither a flush with SYNC nor a second disable gives one
  wait_cycles(200);
  drain(model.idle_close);
  set_enable(0);
  set_enable(1);
  quiet = 1;
  do_flush(1);
  set_enable(0);
  set_enable(1);
  quiet = 1;
  drain(model.idle_close);
  if (model.n_sync_end != 2 || model.n_marker != 7)
    fail($sformatf(
         "after enable: %0d SYNC_END, %0d flush markers (expected 2 and 7)",
         model.n_sync_end,
         model.n_marker
         ));
  // after an OVERFLOW, before the next retired instruction
  quiet = 0;
  stim.p_bubble = 0;
  no = model.n_ovf_msgs;
  wait_cycles(100);
  ready_pct = 0;
  wait_cycles(300);
  quiet = 1;
  wait_cycles(5);
  ready_pct = 100;
  wait_ovf(no + 1);
  wait_cycles(50);
  ne = model.n_sync_end;
  nm = model.n_marker;
  do_flush(1);
  if (model.n_sync_end != ne || model.n_marker != nm + 1)
    fail($sformatf(
         "after an OVERFLOW: %0d SYNC_END, %0d flush markers (expected %0d and %0d)",
         model.n_sync_end,
         model.n_marker,
         ne,
         nm + 1
         ));
  quiet = 0;
  stim.p_bubble = 20;
  run_random(2000);
  end_epoch();
endtask

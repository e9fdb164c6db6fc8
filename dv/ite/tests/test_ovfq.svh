// test_ovfq: overflow with the core quiet when the output opens: the buffer fills while
// msg.ready is low, retirement stops, then the output opens, then retirement resumes. No
// event arrives while the buffer regains space, so the OVERFLOW count is exactly the
// events retired while it was full. A second phase opens the output while retiring.
task automatic test_ovfq();
  start_epoch(0, $urandom_range(32, 4), 64'h0000_0200_0000_0000);
  stim.max_len = 2;
  stim.p_bubble = 0;
  stim.p_trap = 0;
  for (int i = 0; i < 4; i++) begin
    ready_pct = 0;
    wait_cycles($urandom_range(300, 60));
    quiet = 1;
    wait_cycles(20);
    ready_pct = 100;
    wait_cycles(200);
    quiet = 0;
    wait_cycles(200);
  end
  end_epoch();
endtask

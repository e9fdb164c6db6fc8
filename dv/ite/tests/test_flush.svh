// test_flush: flushes with and without SYNC at random points (so with records at random
// places in the pipeline and a message partly filled), through idl_flush_if and through
// the ITE_FLUSH register; disable and re-enable after a flush with SYNC.
task automatic test_flush();
  start_epoch($urandom_range(300, 50), $urandom_range(64, 4), 64'h0000_0000_0040_0000);
  stim.p_trap = 15;
  for (int i = 0; i < 60 * scale; i++) begin
    int sel;
    ready_pct = $urandom_range(100, 30);
    stim.p_bubble = $urandom_range(60, 0);
    wait_cycles($urandom_range(200, 1));
    sel = $urandom_range(9);
    if (sel < 4) do_flush(0);
    else if (sel < 8) do_flush(1);
    else if (sel == 8) reg_flush(1'($urandom_range(1)));
    else begin
      do_flush(1);
      drain(model.idle_close);
      set_enable(0);
      wait_cycles($urandom_range(50, 1));
      set_enable(1);
    end
  end
  end_epoch();
endtask

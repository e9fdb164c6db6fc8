// test_flushpipe: a flush at every pipeline state. The req pulse comes 0 to 12 cycles after
// the last slot that retires before it, so the last event is in the ingress register, the
// record buffer, stage 2, stage 3, the stage-4 register, the open message, or already out;
// with gap 0 slots retire in the cycle of the pulse too and follow the flush. With and
// without SYNC, with the output ready and with it held (the message register full) until
// after the flush. The code mixes loops (an open REPEAT run at the flush), short blocks (a
// discontinuity waiting for its target) and traps.
task automatic test_flushpipe();
  start_epoch($urandom_range(200, 40), 1000, 64'h0000_0000_0080_0000);
  stim.p_trap = 5;
  stim.p_bubble = 40;
  stim.max_len = 4;
  for (int r = 0; r < 2 * scale; r++) begin
    for (int g = 0; g <= 12; g++) begin
      for (int v = 0; v < 4; v++) begin
        ready_pct = 100;
        wait_cycles($urandom_range(60, 15));
        if (v >= 2) begin
          ready_pct = 0;
          ready_release = g + $urandom_range(8, 4);
        end
        flush_gap(1'(v % 2), g);
      end
    end
  end
  end_epoch();
endtask

// test_filt_rand: every instruction filter at once, random (doc/filter.rst): ranges,
// privilege mask, start and stop points at pcs the program visits, changed while disabled
// and while tracing, with traps, random backpressure that overflows the record buffer in
// and out of off periods (Overflow during an off period), and flushes with and without SYNC
// in off periods (Flush during an off period).
task automatic test_filt_rand();
  bit [PC_W-1:0] a;
  bit [PC_W-1:0] pick[$];
  filt_used = 1;
  for (int e = 0; e < 3; e++) begin
    a = {$urandom(), $urandom()} & ~64'h3;
    reset_filters();
    start_epoch($urandom_range(300, 0), $urandom_range(64, 4), a);
    stim.p_far = 0;
    stim.p_trap = $urandom_range(60, 0);
    stim.p_new_tgt = $urandom_range(30, 5);
    stim.p_bubble = $urandom_range(50, 0);
    run_random(2000 * scale);
    for (int k = 0; k < 6; k++) begin
      filt_picks(pick);
      rand_filters({a[63:32], 32'h0}, pick);
      refilter();
      for (int i = 0; i < 4; i++) begin
        ready_pct = $urandom_range(100, 5);
        wait_cycles(400 * scale);
        ready_pct = 100;
        case ($urandom_range(
          3
        ))
          0: do_flush(1'b1);
          1: do_flush(1'b0);
          2: filt_live({16'd0, 4'($urandom()), 4'($urandom()), 4'hF, 1'b0, 3'($urandom())});
          default: ;
        endcase
      end
    end
    end_epoch();
  end
  filt_used = 0;
  reset_filters();
endtask

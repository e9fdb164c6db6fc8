// test_filt_priv: the privilege filter (doc/filter.rst, Privilege; Cases: trap into M with
// M excluded, trap from an excluded region into a traced handler). Random code with many
// traps (handlers in S or M, xret back), each epoch with one mask (U only, U and S, M only,
// none, ...), changed while tracing too (live); off points with OFF_PRIV at a handler's
// first instruction (a pending trap written as TRAP with nh = 7) and on points with PRIV at
// the return.
task automatic test_filt_priv();
  bit [2:0] masks[8] = '{3'b001, 3'b011, 3'b100, 3'b101, 3'b110, 3'b010, 3'b000, 3'b111};
  filt_used = 1;
  for (int e = 0; e < 8; e++) begin
    reset_filters();
    pf_ctrl[2:0] = masks[e];
    start_epoch($urandom_range(300, 8), $urandom_range(64, 4), {$urandom(), $urandom()} & ~64'h3);
    stim.p_trap = 60 + $urandom_range(100);
    stim.p_bubble = $urandom_range(40, 0);
    stim.max_handler = $urandom_range(8, 1);
    run_random(4000 * scale);
    filt_live({24'h0, 4'hF, 1'b0, 3'($urandom())});
    run_random(3000 * scale);
    end_epoch();
  end
  filt_used = 0;
  reset_filters();
endtask

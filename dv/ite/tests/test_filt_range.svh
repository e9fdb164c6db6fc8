// test_filt_range: address-range filters (doc/filter.rst, Address ranges; Off points; On
// points). A loop of 16 sequential instructions with an include range whose bounds sit on
// instructions of the loop (range edges at LO and HI, off at HI + 4 with reason OFF_RANGE, on
// at LO) and an exclude range inside it; then random code near one 4 GB window with random
// ranges (include, exclude, empty), changed while disabled (quasi-static bounds) and while
// tracing (ITE_FILT_CTRL enables and kinds, live).
task automatic test_filt_range();
  bit [PC_W-1:0] a;
  bit [PC_W-1:0] pick[$];
  filt_used = 1;
  // directed: the loop, the include range [a + 16, a + 44], the exclude range [a + 28, a + 28]
  a = 64'h0000_0012_3400_0000;
  reset_filters();
  pf_lo[0] = a + 16;
  pf_hi[0] = a + 44;
  pf_lo[1] = a + 28;
  pf_hi[1] = a + 28;
  pf_ctrl = {16'd0, 4'b0010, 4'b0011, 4'hF, 1'b0, 3'b111};
  start_epoch($urandom_range(200, 0), $urandom_range(64, 4), a);
  stim.p_trap = 0;
  stim.p_bubble = 30;
  stim.def_block(a, 16, ITYPE_BR_T, a, 100, 400);
  run_random(6000 * scale);
  // the exclude range off: one segment per iteration from a + 16 to a + 44
  filt_live({16'd0, 4'b0000, 4'b0001, 4'hF, 1'b0, 3'b111});
  run_random(3000 * scale);
  end_epoch();
  // random ranges over random code
  for (int e = 0; e < 3; e++) begin
    a = {$urandom(), $urandom()} & ~64'h3;
    reset_filters();
    start_epoch($urandom_range(400, 16), $urandom_range(64, 4), a);
    stim.p_far = 0;
    stim.p_trap = 5;
    stim.p_new_tgt = 15;
    run_random(2000 * scale);
    for (int k = 0; k < 5; k++) begin
      filt_picks(pick);
      rand_filters({a[63:32], 32'h0}, pick);
      pf_ctrl[2:0] = 3'b111;
      pf_ssc = 2'b00;
      refilter();
      run_random(3000 * scale);
      filt_live({16'd0, 4'($urandom()), 4'($urandom()), 4'hF, 1'b0, 3'b111});
      run_random(2000 * scale);
    end
    end_epoch();
  end
  filt_used = 0;
  reset_filters();
endtask

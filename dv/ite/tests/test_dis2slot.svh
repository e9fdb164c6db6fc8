// test_dis2slot: the write that clears EN is accepted in a cycle in which every slot retires
// an instruction (registers.rst, ITE_CTRL: the last instruction retired while EN was set ends
// the stream with a SYNC_END; instructions retired after the write are not traced). The
// bench drives RETIRE_WIDTH instructions in every cycle of the register access and does
// not assume the cycle that accepts the write: the model takes the cut from the SYNC_END,
// which must name an instruction retired during the access and the last slot of its cycle;
// the instructions up to it must be traced and none after it. The code around the write is
// straight-line (blocks of 400 instructions), so no record depends on where the cut falls.
// The output is ready, or accepts at random; EN is set again after the stream has drained.
task automatic test_dis2slot();
  bit [PC_W-1:0] a;
  int blen;
  a = 64'h0000_0000_0090_0000;
  blen = 400;
  start_epoch(0, $urandom_range(32, 8), a, 0, 1);
  for (int i = 0; i < 4; i++)
    stim.def_block(a + 64'(i) * 64'h1_0000, blen, ITYPE_JUMP, a + 64'((i + 1) % 4) * 64'h1_0000,
                   100, -1);
  stim.p_trap = 0;
  stim.p_hole = 0;
  for (int r = 0; r < 24; r++) begin
    int nc;
    int k;
    stim.p_bubble = 20;
    ready_pct = 100;
    quiet = 0;
    wait_cycles($urandom_range(120, 30));
    // inside a block, with room for the whole access before its end
    k = 0;
    while (stim.cur_idx < 8 || stim.cur_idx > blen - 80) begin
      @(negedge clk);
      k++;
      if (k > 2000) fail("the retirement never reached the middle of a block");
    end
    stim.p_bubble = 0;
    ready_pct = (r % 2 == 0) ? 100 : 60;
    nc = model.n_dis_cut;
    model.disable_window_begin();
    reg_write(ITE_CTRL, 32'd0);
    wait_cycles(1);
    quiet = 1;
    wait_cycles(2);
    if (!model.disable_window_end()) fail({"model: ", model.err});
    drain(model.idle_close);
    if (model.n_dis_cut != nc + 1)
      fail($sformatf("round %0d: the disable's SYNC_END did not locate the cut", r));
    if (model.cut_slots != int'(RETIRE_WIDTH))
      fail($sformatf(
           "round %0d: %0d instructions retired in the cycle of the cut, expected %0d",
           r,
           model.cut_slots,
           RETIRE_WIDTH
           ));
    set_enable(1);
  end
  end_epoch();
endtask

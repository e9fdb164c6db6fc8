// test_filt_seq: the sequencer-state filter and the reason priority (doc/filter.rst,
// Sequencer state; Reason). seq_i (the core domain's seq_q) changes every 1 to 40 cycles to a
// random state while instructions retire, under random SEQ_MASK values (changed while
// tracing too), alone and with a privilege mask and an include range that fail on part of
// the program (slots failing two or three conditions at once: the reason is the first in
// the order privilege, range, sequencer state); random traps and privilege changes.
task automatic test_filt_seq();
  bit [PC_W-1:0] a;
  bit [PC_W-1:0] pick[$];
  int n_off_seq;
  filt_used = 1;
  for (int e = 0; e < 4; e++) begin
    a = {$urandom(), $urandom()} & ~64'h3;
    reset_filters();
    pf_ctrl[7:4] = 4'($urandom_range(14, 1));
    start_epoch($urandom_range(300, 0), $urandom_range(64, 4), a);
    stim.p_far = 0;
    stim.p_trap = 20;
    stim.p_new_tgt = 15;
    for (int k = 0; k < 6; k++) begin
      if (e >= 2 && k == 1) begin
        // privilege and range conditions too: a range over part of the program
        filt_picks(pick);
        rand_filters({a[63:32], 32'h0}, pick);
        pf_ctrl = {16'd0, 4'b0000, 4'b0001, 4'($urandom_range(14, 1)), 1'b0, 3'b011};
        pf_ssc = 2'b00;
        refilter();
      end
      for (int i = 0; i < 60 * scale; i++) begin
        wait_cycles($urandom_range(40, 1));
        seq_next = 2'($urandom());
      end
      filt_live({pf_ctrl[31:8], 4'($urandom()), 1'b0, pf_ctrl[2:0]});
    end
    end_epoch();
  end
  n_off_seq = model.n_off_exp[OFF_SEQ];
  if (n_off_seq == 0) fail("no off point with OFF_SEQ");
  seq_next = 2'd0;
  wait_cycles(2);
  filt_used = 0;
  reset_filters();
endtask

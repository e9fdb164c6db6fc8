// test_pwr_bp: the corner case of the requirements "a quiesce arriving while the dictionary
// pipeline holds an unemitted packet and the funnel is backpressured". +ROUNDS rounds, core
// by core, each its own capture on both sinks (PWR_TIMEOUT 0: no time-out):
// the memory-sink slave stops answering and filler traffic (dense discontinuities) runs
// until the funnel's output has stalled (no word taken for 100 trace cycles; the filler may
// overflow the encoders, which the checks allow); then the core retires a burst of
// discontinuities that miss the dictionary (every slot a jump to a new address), and the SoC
// lowers its QREQn at its first edge after the last slot, while those records are still in
// the encoder's pipeline. The slave resumes +HOLD (default drawn from 0..600) system cycles
// later. Checks: the quiesce is accepted, only after the slave resumed and after the word
// holding the core's last packet left the funnel (check_accept_words); the capture (on-chip
// sink) passes the full check for the core (no OVERFLOW allowed): the burst's records are
// all in the stream, closed by the flush's SYNC_END, nothing lost. The filler is the next
// core (main) or the core itself in short pieces before the burst (smallest).
class test_pwr_bp #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task stall(bit on);
    env.mem.aw_ready_pct = on ? 0 : 100;
    env.mem.w_ready_pct  = on ? 0 : 100;
  endtask


  virtual task run();
    int unsigned rounds;
    bit [3:0] mask;
    logic [31:0] st;
    setup();
    rounds = arg_int("ROUNDS", (env.num_cores == 1) ? 6 : 8);
    mask = all_cores();
    wait_all_run();
    env.wr(A_PWR_TIMEOUT, 0);
    for (int r = 0; r < rounds; r++) begin
      int c;
      int unsigned hold;
      int unsigned first_acc;
      qres_e res;
      qres_e r2;
      time t_release;
      c = r % env.num_cores;
      hold = arg_int("HOLD", $urandom_range(0, 600));
      env.mem.clear();
      env.clear_expect();
      env.fun_word_t.delete();
      env.fun_rec = 1;
      env.wr(env.A_FUN_CTRL, 0);
      env.msink_start(40'h80_0000_0000, 32'h0004_0000, 0, 0, 32'hFFFF_FFFF, st);
      if (st[11:9] != 0 || !st[0]) env.fail($sformatf("MSINK_STATUS %08h after the start", st));
      env.start_capture(0);
      env.enable_cores(mask);
      stall(1);
      // Another core fills (the core under test keeps its path empty); a single core fills
      // in short pieces, so that it stops soon after the stall with room left for its burst.
      if (env.num_cores > 1)
        fill_until_stalled(env.seed * 5 + r, 4'(1) << ((c + 1) % env.num_cores));
      else fill_until_stalled(env.seed * 5 + r, mask, 4);
      gen_dense(c, $urandom_range(4, 12), env.seed * 1013 + r + 1);
      env.rt[c].done = 0;
      env.rt[c].run();
      env.note_flush(c, 1);
      first_acc = acc_t[c].size();
      fork
        q[c].request(res);
        begin
          repeat (hold) @(posedge env.ctl.sys_clk);
          t_release = $time;
          stall(0);
        end
      join
      if (res != qch_ctrl_model::QRES_ACCEPT)
        env.fail($sformatf("round %0d: core %0d quiesce: %s", r, c, res.name()));
      if (acc_t[c][$] <= t_release)
        env.fail($sformatf(
                 "round %0d: core %0d accepted at %0t with the funnel stalled (%0t)",
                 r,
                 c,
                 acc_t[c][$],
                 t_release
                 ));
      q[c].wait_cycles($urandom_range(4, 60));
      q[c].exit(r2);
      $display("round %0d: core %0d accepted %0d trace cycles after the slave resumed (hold %0d)",
               r, c, trace_edges(t_release, acc_t[c][$]), hold);
      env.stop_both_sinks();
      // The core under test must have lost nothing (no OVERFLOW); the fillers are not checked.
      env.check_capture(4'(1) << c, 0, 1, 0, 0);
      check_accept_words(c, first_acc);
      env.disable_cores(mask);
    end
    env.wr(A_PWR_TIMEOUT, 32'h400);
  endtask
endclass

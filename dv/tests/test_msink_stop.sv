// test_msink_stop: stops while the cores retire (the model is not used: flushes during
// retirement). Two captures of random streams on every core: (1) MSINK_CTRL.STOP written at a
// random point of the retirement: the ring must hold each core's SYNC_END of the stop flush
// and decode, each core's pcs a prefix of what it retired (the end may cut a packet of a
// core that went on retiring after its flush: the marker follows the flush's words, not a
// packet boundary of later traffic); (2) MSINK_CTRL.EN
// written 0 at a random point: capture ends at once, the partial burst goes out as a short
// final burst, the sink becomes idle and stopped, and the ring decodes up to its cut end.
// In both, no burst may be issued once MSINK_STATUS shows stopped.
class test_msink_stop #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task one(bit by_en, int unsigned n);
    string progs[4];
    bit [3:0] mask;
    logic [31:0] st;
    int unsigned polls;
    int unsigned n_aw;
    mask = all_cores();
    mode = 0;
    env.clear_expect();
    env.use_model = 0;
    start_msink(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) progs[c] = $sformatf("random:%0d", n);
    env.seed = env.seed + 7;
    load_progs(mask, progs);
    fork
      env.run_cores(mask);
    join_none
    env.wait_sys($urandom_range(300, 1500));
    if (env.rt[0].done) env.fail("the cores finished before the stop: lengthen the streams");
    if (by_en) begin
      env.wr(env.A_MSINK_CTRL, 32'h0);
    end else begin
      for (int c = 0; c < env.num_cores; c++) env.note_flush(c, 1);
      env.wr(env.A_MSINK_CTRL, 32'h9);
    end
    polls = 0;
    do begin
      env.rd(env.A_MSINK_STATUS, st);
      polls++;
      if (polls > 4000) env.fail($sformatf("MSINK_STATUS %08h: not stopped", st));
    end while (!st[3] || st[6]);
    n_aw = env.mem.n_aw;
    for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
    env.wait_sys(200);
    if (env.mem.n_aw != n_aw)
      env.fail($sformatf("%0d bursts issued after the capture stopped", env.mem.n_aw - n_aw));
    $display("%s: %s during retirement, %0d bursts", name, by_en ? "EN 0" : "STOP", n_aw);
    check_ring(mask, 1, 0, 1);
    for (int c = 0; c < env.num_cores; c++)
      if (!by_en && env.idec[c].n_sync_end == 0)
        env.fail($sformatf("core %0d: no SYNC_END of the stop flush in the ring", c));
    for (int c = 0; c < env.num_cores; c++)
      if (env.idec[c].pcs.size() >= env.rt[c].retired_pcs.size())
        env.fail($sformatf(
                 "core %0d: %0d pcs rebuilt of %0d retired: the stop came too late",
                 c,
                 env.idec[c].pcs.size(),
                 env.rt[c].retired_pcs.size()
                 ));
    env.disable_cores(mask);
    env.use_model = 1;
  endtask

  virtual task run();
    setup_agent();
    one(0, arg_int("N", 4000));
    one(1, arg_int("N", 4000));
  endtask
endclass

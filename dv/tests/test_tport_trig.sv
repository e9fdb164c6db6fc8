// test_tport_trig: the trigger on the port and the stop after it (doc/tport.rst, Trigger and
// stop). Every core retires a dense stream (+N events, far more trace than the port moves)
// so the port's FIFO stays full and its pointers wrap many times before the trigger; the
// on-chip sink captures the same run, read while it runs. A software trigger (TP_TRIGGER) is
// written after +AT pieces of +PIECE events; a second one a piece later must be ignored.
// +TSTOP=1 (default): TRIG_STOP with TP_POST_COUNT +POST bytes (random when absent): after the
// marker (a TP_TRIG pattern, or the marker cycle) exactly ceil(POST / (W/8)) data words, then
// the port stops (STOPPED, STOP_TRIG, TRIGGERED, not STOP_FLUSH), while the sink goes on: the
// stopped port does not hold back the funnel, and the sink's stream passes the full check.
// +TSTOP=0: the marker only, then a stop with flush (exact drain). In both the port's data
// words are the first words of the sink's stream, none lost or repeated, one marker, more
// than 16 data words before it, and TP_BYTES counts them.
class test_tport_trig #(
  int RW = 2
) extends tport_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w);
    super.new(env, name, tpc, tp_max_w);
  endfunction

  virtual task run();
    bit tstop;
    logic [31:0] post;
    int unsigned at;
    int unsigned piece;
    int unsigned n;
    int unsigned n_trig;
    int unsigned exp_after;
    logic [31:0] st;
    bit [3:0] mask;
    retire_bfm#(RW)::slot_t full[4][$];
    check_config();
    tstop = arg_int("TSTOP", 1);
    post = arg_int("POST", $urandom_range(40 * nb, 0));
    at = arg_int("AT", 3);
    piece = arg_int("PIECE", 512);
    n = arg_int("N", 6000);
    mask = all_cores();
    env.clear_expect();
    env.wr(env.A_FUN_CTRL, 0);
    env.wr(A_REPL_FILTER_SRAM, 32'h1FF);
    tp_start(arg_int("LW", max_lw), arg_int("CTL", 0), 9'h1FF, tstop, post);
    cap_start(64);
    env.start_capture(0);
    env.start_drain();
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      gen_dense(c, n, env.seed * 13 + c + 1);
      full[c] = env.rt[c].events;
    end
    // Pieces by hand: the trigger between them.
    for (int p = 0; p * piece < n; p++) begin
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].events.delete();
        for (int unsigned i = p * piece; i < (p + 1) * piece && i < full[c].size(); i++)
        env.rt[c].events.push_back(full[c][i]);
      end
      env.run_cores(mask);
      env.drain(env.depth / 4);
      if (p == int'(at)) env.wr(A_TP_TRIGGER, 1);
      if (p == int'(at) + 1) env.wr(A_TP_TRIGGER, 1);
    end
    for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
    if (tstop) begin
      wait_status(S_STOPPED, 1, st);
      if (!st[S_TRIGGERED] || !st[S_STOP_TRIG] || st[S_STOP_FLUSH] || st[S_ACTIVE])
        tp_fail($sformatf(
                "TP_STATUS %08h after the stop on the trigger (expected STOPPED, %s",
                st,
                "TRIGGERED, STOP_TRIG)"
                ));
      env.stop_capture();
      tcov.sample_end((post == 0) ? tport_coverage::E_TRIG0 : tport_coverage::E_TRIGN, ctl);
    end else begin
      stop_both();
      env.rd(A_TP_STATUS, st);
      if (!st[S_TRIGGERED]) tp_fail($sformatf("TP_STATUS %08h: TRIGGERED not set", st));
      tcov.sample_end(tport_coverage::E_MARK, ctl);
    end
    cap_decode();
    check_start();
    check_bytes();
    read_sink_rest();
    compare_port(tstop);
    n_trig = 0;
    foreach (tdec.pat_kind[i]) if (tdec.pat_kind[i] == tport_decoder::K_TRIG) n_trig++;
    if (n_trig != 1) tp_fail($sformatf("%0d trigger markers on the port, expected 1", n_trig));
    if (tdec.trig_word <= 16)
      tp_fail(
        $sformatf(
        "the trigger was marked after %0d data words: the FIFO had not wrapped", tdec.trig_word));
    exp_after = (post + nb - 1) / nb;
    $display("%s: trigger marked after data word %0d, %0d words after it (TP_POST_COUNT %0d)",
             name, tdec.trig_word, tdec.n_words - tdec.trig_word, post);
    if (tstop && tdec.n_words - tdec.trig_word != exp_after)
      tp_fail($sformatf(
              "%0d data words after the trigger marker, TP_POST_COUNT %0d gives %0d",
              tdec.n_words - tdec.trig_word,
              post,
              exp_after
              ));
    // The sink, not held back by the stopped port, has the whole trace (up to the dense
    // streams' overflow at the stop, so not ending with a SYNC_END).
    env.sdec.take_bytes(sink_raw, 0);
    env.check_capture(mask, 0, 0, 0, 1);
  endtask
endclass

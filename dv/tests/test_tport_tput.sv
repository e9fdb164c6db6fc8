// test_tport_tput: the port's throughput target (doc/tport.rst, Counting and throughput):
// at TP_MAX_W pins (+LW, default log2(TP_MAX_W)), framing +CTL, the reset sync period,
// every core retires a dense stream (+N events, far more trace than the port moves) without
// a pause; the on-chip sink does not capture. Stop with flush of the port; its stream must
// parse (stream_decoder) and TP_BYTES count its data words. "While the funnel has words for
// the port": the port cycles in which the replicator's port output offered a word at every
// trace edge since the previous port cycle (tport_if.has_words). Over the longest run of such
// cycles (at least +MIN_CYC), the beats carrying data words (W / w per data word that starts
// in the run) over all beats of the run must be at least +TARGET per mille (990); printed as
// FIGURE tport_data_beats_pct (+FIG names it otherwise).
class test_tport_tput #(
  int RW = 2
) extends tport_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w);
    super.new(env, name, tpc, tp_max_w);
  endfunction

  virtual task run();
    int unsigned n;
    int best_a;
    int best_len;
    int a;
    longint data_beats;
    real pct;
    int unsigned target;
    check_config();
    n = arg_int("N", 20000);
    // The on-chip sink discards (not capturing) so the streams run without pauses for its
    // readout; the port alone is stopped with flush and its stream decoded.
    env.clear_expect();
    env.wr(env.A_FUN_CTRL, 0);
    env.wr(env.A_SINK_CTRL, 0);
    env.wr(A_REPL_FILTER_SRAM, 32'h1FF);
    tp_start(arg_int("LW", max_lw), arg_int("CTL", 0), 9'h1FF);
    cap_start(64);
    env.wr(env.A_FUN_CTRL, 1);
    env.enable_cores(all_cores());
    for (int c = 0; c < env.num_cores; c++) gen_dense(c, n, env.seed * 13 + c + 1);
    env.run_cores(all_cores());
    begin
      logic [31:0] st;
      for (int c = 0; c < env.num_cores; c++) env.note_flush(c, 1);
      env.wr(A_TP_CTRL, ctrl | (1 << C_STOP));
      wait_status(S_STOPPED, 1, st, 20000);
      if (!st[S_STOP_FLUSH]) tp_fail($sformatf("TP_STATUS %08h: STOP_FLUSH not set", st));
      wait_status(S_DRAINED, 1, st);
    end
    cap_decode();
    check_start();
    check_bytes();
    begin
      string e;
      e = env.sdec.decode(tdec.bytes, 0);
      if (e != "") tp_fail({"port stream: stream decoder: ", e});
    end
    // Longest run of enabled cycles with words for the port.
    best_a = 0;
    best_len = 0;
    a = -1;
    for (int c = 0; c <= tpc.rise.size(); c++) begin
      bit ok;
      ok = (c < tpc.rise.size()) && tpc.words[c] && tpc.en[c];
      if (ok && a < 0) a = c;
      if (!ok && a >= 0) begin
        if (c - a > best_len) begin
          best_len = c - a;
          best_a = a;
        end
        a = -1;
      end
    end
    data_beats = 0;
    foreach (tdec.word_cyc[i])
      if (int'(tdec.word_cyc[i]) >= best_a && int'(tdec.word_cyc[i]) < best_a + best_len)
        data_beats += env.funnel_w / w;
    pct = (best_len == 0) ? 0.0 : 100.0 * real'(data_beats) / real'(2 * best_len);
    $display("%s: longest run with words for the port: %0d cycles from capture cycle %0d, %0d %s",
             name, best_len, best_a, data_beats, "data beats");
    $display("FIGURE %s %.2f", arg_str("FIG", "tport_data_beats_pct"), pct);
    if (best_len < int'(arg_int("MIN_CYC", 20000)))
      tp_fail($sformatf(
              "the funnel had words for the port for %0d cycles at most, %0d needed",
              best_len,
              arg_int(
                "MIN_CYC", 20000
              )
              ));
    target = arg_int("TARGET", 990);
    if (pct * 10.0 < real'(target))
      tp_fail($sformatf(
              "%.2f %% of the beats carried data while the funnel had words, target %0.1f %%",
              pct,
              real'(target) / 10.0
              ));
  endtask
endclass

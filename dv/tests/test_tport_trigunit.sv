// test_tport_trigunit: the trigger unit's trigger on the port (doc/tport.rst, Trigger and
// stop; doc/trig.rst, Outputs of the trigger): the trace-domain pulse that the on-chip sink
// takes (sink_trig) also reaches the port. Comparator 0 matches every retired pc of core 0
// and the trigger fires on its event; the unit is armed (TRIG_CTRL.ARM) after +AT pieces of
// +PIECE events, so it fires at core 0's first retirement of the next piece; it is armed
// again a piece later and fires a second time, which the port must ignore. Every core
// retires a dense stream (+N events), so the port's FIFO is full and wraps before the
// trigger; the on-chip sink (circular mode: it records the trigger and goes on) captures
// the same run, read while it runs. Framing +CTL, width +LW (default log2(TP_MAX_W)).
// +TSTOP=1 (default): TRIG_STOP with TP_POST_COUNT +POST bytes: after the marker (TP_TRIG, or
// the marker cycle) exactly ceil(POST / (W/8)) data words, counted in the port's words, then
// the stop (STOPPED, STOP_TRIG, TRIGGERED, not STOP_FLUSH); the sink, not held back, passes
// the full check. +TSTOP=0: the marker only, then a stop with flush of port and sink.
// Both: exactly one marker, placed after every data word the port had sent before the arm
// (TP_BYTES read just before it); the port's words are the first words of the sink's stream
// (none lost or repeated); TP_BYTES counts them; TRIG_STATUS shows the trigger on its event
// and TRIG_COUNT the two triggers.
class test_tport_trigunit #(
  int RW = 2
) extends tport_vt_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w, ck);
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
    logic [31:0] b_arm;
    logic [31:0] cnt0;
    bit [3:0] mask;
    retire_bfm#(RW)::slot_t full[4][$];
    check_config();
    tstop = arg_int("TSTOP", 1);
    post = arg_int("POST", 0);
    at = arg_int("AT", 3);
    piece = arg_int("PIECE", 512);
    n = arg_int("N", 6000);
    mask = all_cores();
    env.rd(A_TRIG_COUNT, cnt0);
    trig_unit_setup(0);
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
    b_arm = 0;
    for (int p = 0; p * piece < n; p++) begin
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].events.delete();
        for (int unsigned i = p * piece; i < (p + 1) * piece && i < full[c].size(); i++)
        env.rt[c].events.push_back(full[c][i]);
      end
      // Armed between pieces (retirement quiet): the trigger fires in the next piece.
      if (p == int'(at) + 1) begin
        env.rd(A_TP_BYTES, b_arm);
        trig_unit_arm();
      end
      if (p == int'(at) + 2) trig_unit_arm();
      env.run_cores(mask);
      env.drain(env.depth / 4);
    end
    for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
    // Trigger unit: fired on EVT (TRIG_STATUS[5]), twice since the test began.
    begin
      logic [31:0] ts;
      logic [31:0] tc;
      env.rd(A_TRIG_STATUS, ts);
      env.rd(A_TRIG_COUNT, tc);
      if (!ts[1] || !ts[5])
        tp_fail($sformatf("TRIG_STATUS %08h: the trigger did not fire on its event", ts));
      if (tc - cnt0 != 2)
        tp_fail($sformatf("TRIG_COUNT %0d, %0d before the test: 2 triggers expected", tc, cnt0));
    end
    if (tstop) begin
      wait_status(S_STOPPED, 1, st);
      if (!st[S_TRIGGERED] || !st[S_STOP_TRIG] || st[S_STOP_FLUSH] || st[S_ACTIVE])
        tp_fail($sformatf(
                "TP_STATUS %08h after the stop on the trigger (expected STOPPED, %s",
                st,
                "TRIGGERED, STOP_TRIG)"
                ));
      env.stop_capture();
      vcov.cg_trig.sample((post == 0) ? tport_vt_coverage::T_STOP0 : tport_vt_coverage::T_STOPN,
                          ctl);
    end else begin
      stop_both();
      env.rd(A_TP_STATUS, st);
      if (!st[S_TRIGGERED]) tp_fail($sformatf("TP_STATUS %08h: TRIGGERED not set", st));
      vcov.cg_trig.sample(tport_vt_coverage::T_MARK, ctl);
    end
    trig_unit_off(0);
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
    if (tdec.trig_word < int'(b_arm / nb))
      tp_fail($sformatf(
              "the trigger was marked after data word %0d, but %0d words were sent before %s",
              tdec.trig_word,
              b_arm / nb,
              "the arm"
              ));
    exp_after = (post + nb - 1) / nb;
    $display("%s: armed after %0d port words, marked after data word %0d, %0d words after it %s",
             name, b_arm / nb, tdec.trig_word, tdec.n_words - tdec.trig_word,
             $sformatf("(TP_POST_COUNT %0d)", post));
    if (tstop && tdec.n_words - tdec.trig_word != exp_after)
      tp_fail($sformatf(
              "%0d data words after the trigger marker, TP_POST_COUNT %0d gives %0d",
              tdec.n_words - tdec.trig_word,
              post,
              exp_after
              ));
    // The sink has the whole trace (up to the dense streams' overflow at the stop).
    env.sdec.take_bytes(sink_raw, 0);
    env.check_capture(mask, 0, 0, 0, 1);
  endtask
endclass

// test_tport_quiesce: a subsystem quiesce while the port drains (doc/tport.rst, Power;
// doc/pwr.rst, Subsystem quiesce, Clock-gate map). The port runs at width +LW (default 1:
// two pins, slower than the funnel) in framing +CTL; commit-log programs (+PROGS) on the
// cores of +CORES are driven in pieces of +PIECE events, the on-chip sink read between
// them. After piece +QAT, with retirement quiet and TP_STATUS.DRAINED still 0 (the port has words
// to send: the check fails otherwise), the SoC's controller requests the subsystem quiesce
// (PWR_TIMEOUT +PTO, default 0: no time-out, since a narrow port drains slowly). Checked:
// - the quiesce is accepted; from 8 system cycles after the accept over +STAY system cycles
//   neither tp_rgclk nor tp_gclk has an edge (root gate closed), and the pins hold fill
//   (continuous framing) or an idle cycle with tp_clk_en high;
// - the port's clocks ran between the request and the accept (the drain), and the capture
//   up to the accept decodes by itself: its data words are exactly the words the on-chip
//   sink holds at the quiesce, then the idle pattern (or idle cycles) and nothing cut;
// - the exit (QREQn high, Q_RUN) resumes the port: the capture after the accept aligns again
//   at the port's first TP_SYNC after fill only (or with no data beat before its first idle
//   cycle), the rest of the programs is driven, stop with flush of port and sink;
// - the port's data words of both parts together equal the sink's stream (none lost or
//   repeated), TP_BYTES counts them, and the port's stream passes the full check (each core's
//   pc sequence equal to its commit log across the quiesce; the narrow port back-pressures
//   the sources, so OVERFLOW is allowed, and the trace may end inside one, unless +OVF=0).
class test_tport_quiesce #(
  int RW = 2
) extends tport_vt_test #(RW);
  longint n_rg;  // edges of tp_rgclk while counting
  longint n_g;   // edges of tp_gclk while counting
  bit     counting;

  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w, ck);
  endfunction

  // Counts the port clocks' rising edges while counting is set (runs for the whole test).
  protected task count_edges();
    fork
      forever begin
        @(posedge ck.rgclk);
        if (counting) n_rg++;
      end
      forever begin
        @(posedge ck.gclk);
        if (counting) n_g++;
      end
    join_none
  endtask

  virtual task run();
    string items[$];
    string progs[4];
    bit [3:0] cmask;
    int unsigned qat;
    int unsigned piece;
    int unsigned stay;
    int unsigned i_acc;
    int unsigned i_win0;
    int unsigned i_win1;
    int unsigned n_q;
    logic [31:0] st;
    logic [8:0] filt;
    qch_ctrl_model::qres_e res;
    tport_capture p1;
    tport_capture p2;
    tport_decoder d1;
    tport_decoder d2;
    retire_bfm#(RW)::slot_t full[4][$];
    int unsigned nmax;
    read_cfg();
    check_config();
    qat = arg_int("QAT", 1);
    piece = arg_int("PIECE", 1024);
    stay = arg_int("STAY", 400);
    filt = 9'(arg_int("FILT", 'h1FF));
    split(arg_str("PROGS", "crc32,fir,matmul,sort"), items);
    cmask = arg_int("CORES", 15) & all_cores();
    for (int c = 0; c < env.num_cores; c++) progs[c] = items[c%items.size()];
    env.wr(A_PWR_TIMEOUT, arg_int("PTO", 0));
    n_rg = 0;
    n_g = 0;
    counting = 0;
    count_edges();
    capture_begin_period(arg_int("LW", 1), arg_int("CTL", 0), filt, cmask, progs, 0, 8192);
    nmax = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      full[c] = env.rt[c].events;
      if (full[c].size() > nmax) nmax = full[c].size();
    end
    if ((qat + 1) * piece >= nmax)
      tp_fail($sformatf(
              "+QAT %0d x +PIECE %0d leaves nothing to drive after the quiesce", qat, piece));
    for (int p = 0; p * piece < nmax; p++) begin
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].events.delete();
        for (int unsigned i = p * piece; i < (p + 1) * piece && i < full[c].size(); i++)
        env.rt[c].events.push_back(full[c][i]);
      end
      env.run_cores(cmask);
      if (p != int'(qat)) begin
        env.drain(env.depth / 4);
        continue;
      end
      // The quiesce, with the port still sending (retirement quiet).
      env.rd(A_TP_STATUS, st);
      if (st[S_DRAINED] || !st[S_ACTIVE])
        tp_fail($sformatf(
                "TP_STATUS %08h before the quiesce: the port is not draining (narrow the %s",
                st,
                "port or lengthen +PIECE)"
                ));
      for (int c = 0; c < env.num_cores; c++) env.note_flush(c, 1);
      n_rg = 0;
      n_g = 0;
      counting = 1;
      env.qsys.request(res);
      counting = 0;
      i_acc = tpc.rise.size();
      if (res != qch_ctrl_model::QRES_ACCEPT)
        tp_fail($sformatf("subsystem quiesce with the port draining: %s, not accepted", res.name()
                ));
      $display("%s: quiesce accepted after %0d controller cycles, %0d tp_rgclk and %0d %s", name,
               env.qsys.resp_cycles[$], n_rg, n_g, "tp_gclk edges during the drain");
      if (n_g == 0) tp_fail("the port clock did not run between the request and the accept");
      env.qsys.wait_cycles(8);
      i_win0 = tpc.rise.size();
      n_rg = 0;
      n_g = 0;
      counting = 1;
      env.qsys.wait_cycles(stay);
      counting = 0;
      i_win1 = tpc.rise.size();
      if (n_rg != 0 || n_g != 0)
        tp_fail($sformatf(
                "subsystem stopped: %0d edges of tp_rgclk and %0d of tp_gclk in %0d cycles",
                n_rg,
                n_g,
                stay
                ));
      if (i_win1 <= i_win0) tp_fail("the capture agent saw no port cycle while stopped");
      for (int unsigned c = i_win0; c < i_win1; c++)
      if (!tpc.en[c] || tpc.rise[c] != 0 || tpc.fall[c] != 0 || tpc.ctl[c] != 0)
        tp_fail($sformatf(
                "port cycle %0d while stopped: clk_en %0d rise %h fall %h ctl %b (expected %s",
                c,
                tpc.en[c],
                tpc.rise[c],
                tpc.fall[c],
                tpc.ctl[c],
                "tp_clk_en high and every pin 0)"
                ));
      env.qsys.exit(res);
      if (res != qch_ctrl_model::QRES_ACCEPT) tp_fail("exit from the quiesce ended by a reset");
      // Everything the sink holds at the quiesce (retirement still quiet).
      env.drain(0);
      n_q = env.sdec.raw.size();
      vcov.cg_quiesce.sample(ctl, lw);
    end
    for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
    stop_both();
    wait_tp((pat_words() + 4) * word_cycles(lw) + 64);
    tpc.stop();
    // The capture in two parts: up to the accept, and from it (the port clock stopped in
    // between, so a capture device aligns again at the next pattern).
    d1 = new();
    d2 = new();
    p1 = part_of(0, i_acc);
    p2 = part_of(i_acc, tpc.rise.size());
    decode_part(p1, d1, "up to the accept");
    decode_part(p2, d2, "after the accept");
    if (d1.aligned_cyc < 0 || d2.aligned_cyc < 0) tp_fail("a part of the capture never aligned");
    if (d1.tail_ones != 0 || d2.tail_ones != 0)
      tp_fail($sformatf(
              "a part of the capture ends inside a word (%0d, %0d)", d1.tail_ones, d2.tail_ones));
    if (ctl == 0) begin
      int unsigned k1;
      k1 = d1.pat_kind.size();
      if (d1.pat_kind[0] != tport_decoder::K_SYNC || d1.pre_nonzero != 0)
        tp_fail("up to the accept: the capture does not begin with fill words and a TP_SYNC");
      if (d1.pat_kind[k1-1] != tport_decoder::K_IDLE || d1.pat_word[k1-1] != d1.n_words)
        tp_fail($sformatf(
                "up to the accept: the last pattern (kind %0d after %0d of %0d data words) %s",
                d1.pat_kind[k1-1],
                d1.pat_word[k1-1],
                d1.n_words,
                "is not a TP_IDLE after the last data word"
                ));
      if (d2.pat_kind[0] != tport_decoder::K_SYNC || d2.pat_word[0] != 0 || d2.pre_nonzero != 0)
        tp_fail("after the accept: the port does not resume with fill words and a TP_SYNC");
    end else if (d1.pre_beats != 0 || d2.pre_beats != 0) begin
      tp_fail(
        $sformatf(
        "data beats before the first idle cycle of a part (%0d, %0d)", d1.pre_beats, d2.pre_beats));
    end
    // The port's words of both parts as one stream.
    tdec.clear();
    foreach (d1.bytes[i]) tdec.bytes.push_back(d1.bytes[i]);
    foreach (d2.bytes[i]) tdec.bytes.push_back(d2.bytes[i]);
    tdec.n_words = d1.n_words + d2.n_words;
    check_bytes();
    read_sink_rest();
    compare_port();
    // Up to the accept: exactly the words the sink held at the quiesce.
    begin
      byte unsigned head[$];
      byte unsigned exp1[$];
      for (int unsigned i = 0; i < n_q; i++) head.push_back(sink_raw[i]);
      fmodel.reset();
      fmodel.filter(head, nb, filt, exp1);
      $display("%s: %0d data words up to the accept, the sink held %0d bytes (%0d %s", name,
               d1.n_words, n_q, exp1.size() / nb, "port words) at the quiesce");
      if (d1.bytes.size() != exp1.size())
        tp_fail($sformatf(
                "the port sent %0d data bytes before its clock stopped, the sink's %s %0d",
                d1.bytes.size(),
                "stream up to the quiesce gives",
                exp1.size()
                ));
    end
    compare_sources();
    env.sdec.take_bytes(tdec.bytes, 0);
    env.sdec.pad_after_sync = (filt != 9'h1FF);
    // With OVERFLOW allowed a trace may end inside one (the port back-pressures the sources up
    // to the stop), so it need not end with the SYNC_END of the last pc.
    env.check_capture(cmask & filt[3:0], 0, arg_int("OVF", 1) == 0, 0, arg_int("OVF", 1));
    env.sdec.pad_after_sync = 0;
    env.disable_cores(cmask);
  endtask
endclass

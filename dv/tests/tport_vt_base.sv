// tport_vt_test: base of the trace-port tests of tport_vt_tests.svh (doc/tport.rst), on top
// of tport_test (its capture, decoder, filter reference and checks). Adds what those tests
// share and tport_test does not have:
// - the trigger unit (frame 5, doc/trig.rst): comparator 0 on every retired pc of one core
//   (CMODE_IN from 0 to all ones) and the trigger on its event, armed by the test, so that
//   the trigger fires at the first retirement after the arm;
// - a part of a capture (port cycles a to b) decoded on its own, for a capture in which the
//   port clock stopped and the capture device has to align again at the next pattern;
// - the spacing of the alignment syncs (Framing, Counting and throughput) checked on a
//   decoded capture, in both framings;
// - a stop with flush of the port and both sinks at once (the replicator merges the three
//   requests into one funnel flush);
// - the port's clock controls and probes (tport_clk_if) and the coverage of these tests.
class tport_vt_test #(
  int RW = 2
) extends tport_test #(RW);
  // Frame 5, trigger unit (doc/trig.rst, Registers)
  localparam logic [16:0] A_TRIG_CTRL = 17'h05000;
  localparam logic [16:0] A_TRIG_STATUS = 17'h05004;
  localparam logic [16:0] A_TRIG_COUNT = 17'h05008;
  localparam logic [16:0] A_CMP0_CTRL = 17'h05100;
  localparam logic [16:0] A_CMP0_A_LO = 17'h05104;
  localparam logic [16:0] A_CMP0_A_HI = 17'h05108;
  localparam logic [16:0] A_CMP0_B_LO = 17'h0510C;
  localparam logic [16:0] A_CMP0_B_HI = 17'h05110;
  localparam logic [16:0] A_CMP0_STATUS = 17'h05114;
  // TRIG_CTRL fields
  localparam logic [31:0] TRIG_EN = 32'h1;
  localparam logic [31:0] TRIG_ARM = 32'h2;
  localparam logic [31:0] TRIG_EVT_EN = 32'h4;
  localparam int unsigned EVT_CMP0 = 0;  // event of comparator 0
  localparam int unsigned CMODE_IN = 1;  // A <= x <= B
  localparam int unsigned CSRC_PC = 0;
  // Frame 7, power controller (doc/pwr.rst, Registers)
  localparam logic [16:0] A_PWR_CTRL = 17'h07000;
  localparam logic [16:0] A_PWR_TIMEOUT = 17'h07008;
  localparam logic [16:0] A_PWR_STATUS = 17'h07010;

  virtual tport_clk_if ck;
  tport_vt_coverage    vcov;

  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w);
    this.ck = ck;
    vcov = new();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Trigger unit
  // ---------------------------------------------------------------------------------------
  // Comparator 0 on every retired pc of core c, the trigger on its event, not armed. The
  // comparator is changed as doc/trig.rst (Configuration crossing) asks: EN cleared with the
  // other fields as read, CMP_STATUS.ACTIVE polled until 0 (then it must be unlocked), the
  // configuration written, EN set.
  task trig_unit_setup(int unsigned c);
    logic [31:0] st;
    logic [31:0] cc;
    int unsigned polls;
    env.wr(A_TRIG_CTRL, 0);
    env.rd(A_CMP0_CTRL, cc);
    env.rd(A_CMP0_STATUS, st);
    $display("%s: CMP_CTRL_0 %08h CMP_STATUS_0 %08h before the set-up", name, cc, st);
    env.wr(A_CMP0_CTRL, cc & ~32'h1);
    polls = 0;
    do begin
      env.rd(A_CMP0_STATUS, st);
      polls++;
      if (polls > 200) tp_fail($sformatf("CMP_STATUS_0 %08h: still active with EN 0", st));
    end while (st[0]);
    if (st[1]) tp_fail($sformatf("CMP_STATUS_0 %08h: locked with EN 0 and ACTIVE 0", st));
    env.wr(A_CMP0_A_LO, 0);
    env.wr(A_CMP0_A_HI, 0);
    env.wr(A_CMP0_B_LO, 32'hFFFF_FFFF);
    env.wr(A_CMP0_B_HI, 32'hFFFF_FFFF);
    env.wr(A_CMP0_CTRL, 1 | (CMODE_IN << 1) | (CSRC_PC << 4) | (c << 8));
    env.wr(A_TRIG_CTRL, TRIG_EN | TRIG_EVT_EN | (EVT_CMP0 << 8));
  endtask

  // Arms the trigger unit: it fires at the next retirement of the comparator's core.
  task trig_unit_arm();
    env.wr(A_TRIG_CTRL, TRIG_EN | TRIG_ARM | TRIG_EVT_EN | (EVT_CMP0 << 8));
  endtask

  // Comparator and trigger off again: EN cleared with the other fields unchanged (a write
  // that changes them while the comparator is locked answers PSLVERR, doc/trig.rst).
  task trig_unit_off(int unsigned c);
    env.wr(A_TRIG_CTRL, 0);
    env.wr(A_CMP0_CTRL, (CMODE_IN << 1) | (CSRC_PC << 4) | (c << 8));
  endtask

  // ---------------------------------------------------------------------------------------
  // Parts of a capture
  // ---------------------------------------------------------------------------------------
  // The samples of port cycles a .. b - 1 of the agent's last capture as a capture of their
  // own (not sampling), for tport_decoder.
  function tport_capture part_of(int unsigned a, int unsigned b);
    tport_capture p;
    p = new(tpc.vif);
    p.name = $sformatf("%s (cycles %0d to %0d)", tpc.name, a, b);
    p.w = tpc.w;
    for (int unsigned c = a; c < b && c < tpc.rise.size(); c++) begin
      p.rise.push_back(tpc.rise[c]);
      p.fall.push_back(tpc.fall[c]);
      p.ctl.push_back(tpc.ctl[c]);
      p.en.push_back(tpc.en[c]);
      p.words.push_back(tpc.words[c]);
    end
    return p;
  endfunction

  // Decodes a part of a capture into d; what failed is reported with the part's name.
  function void decode_part(tport_capture p, tport_decoder d, string what);
    string e;
    if (tpc.n_errors != 0) tp_fail({"capture agent: ", tpc.first_error});
    e = d.decode(p, w, ctl, env.funnel_w);
    if (e != "") tp_fail({what, ": port decoder: ", e});
    $display("%s: %s: %0d cycles, %0d data words, %0d markers, %0d fill words, %0d idle cycles",
             name, what, p.rise.size(), d.n_words, d.pat_kind.size(), d.n_fill, d.n_idle_cyc);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sync spacing (doc/tport.rst, Framing; Counting and throughput)
  // ---------------------------------------------------------------------------------------
  // pw_words = floor(TP_SYNC_PERIOD / (W/8)): a sync is due once that many data words were
  // sent since the last TP_SYNC or TP_TRIG, and goes out at the next slot that finds a word
  // (a trigger marker first when one is pending); a slot without a word starts a gap, which
  // always ends with a sync. Continuous framing, from the decoded markers: no more than
  // pw_words data words follow a TP_SYNC or TP_TRIG before the next one or the end; a TP_SYNC
  // that does not end a gap (no TP_IDLE just before it) comes after exactly pw_words data
  // words. Control-pin framing, from the capture (the sync is one idle cycle, and an idle
  // slot starts a gap that a sync ends, so a gap shows as two or more zero cycles): every run
  // of data words between zero cycles holds at most pw_words words, and a run followed by
  // one idle cycle and then data (a due sync) exactly pw_words. Returns the syncs seen that
  // followed data back to back (periodic syncs).
  function int unsigned check_sync_spacing(tport_decoder d, int unsigned pw_words);
    int unsigned n_per;
    n_per = 0;
    if (ctl == 0) begin
      int unsigned last;
      if (d.pat_kind.size() == 0) tp_fail("sync spacing: no pattern in the capture");
      last = d.pat_word[0];
      for (int i = 1; i < d.pat_kind.size(); i++) begin
        int unsigned since;
        since = d.pat_word[i] - last;
        if (since > pw_words)
          tp_fail($sformatf(
                  "sync spacing: %0d data words between syncs (marker %0d), the period is %0d",
                  since,
                  i,
                  pw_words
                  ));
        if (d.pat_kind[i] == tport_decoder::K_SYNC &&
            d.pat_kind[i-1] != tport_decoder::K_IDLE) begin
          if (since != pw_words)
            tp_fail($sformatf(
                    "sync spacing: a TP_SYNC after %0d data words (not after a gap), period %0d",
                    since,
                    pw_words
                    ));
          n_per++;
        end
        if (d.pat_kind[i] != tport_decoder::K_IDLE) last = d.pat_word[i];
      end
      if (d.n_words - last > pw_words)
        tp_fail($sformatf(
                "sync spacing: %0d data words after the last sync, the period is %0d",
                d.n_words - last,
                pw_words
                ));
    end else begin
      int unsigned run_beats;
      int unsigned zeros;
      int unsigned prev_run;
      bit aligned;
      bit prev_marker;
      int unsigned bpw;
      bpw = env.funnel_w / w;  // beats per word
      aligned = 0;
      run_beats = 0;
      zeros = 0;
      prev_run = 0;
      prev_marker = 0;
      foreach (tpc.rise[c]) begin
        if (!tpc.en[c]) continue;
        if (tpc.ctl[c] == 2'b11) begin
          if (!aligned) continue;
          if (zeros != 0) begin
            // Data after zero cycles: the run before them ended with a due sync when one
            // idle cycle (no marker) separates the two runs.
            if (zeros == 1 && !prev_marker && prev_run != 0) begin
              if (prev_run != pw_words)
                tp_fail($sformatf(
                        "sync spacing: one idle cycle after %0d data words (cycle %0d), %s %0d",
                        prev_run,
                        c,
                        "period",
                        pw_words
                        ));
              n_per++;
            end
            zeros = 0;
            prev_marker = 0;
            run_beats = 0;
          end
          run_beats += 2;
          if (run_beats / bpw > pw_words)
            tp_fail($sformatf(
                    "sync spacing: more than %0d data words without an idle cycle (cycle %0d)",
                    pw_words,
                    c
                    ));
        end else begin
          if (aligned && zeros == 0) prev_run = run_beats / bpw;
          aligned = 1;
          zeros++;
          if (tpc.rise[c] != 0) prev_marker = 1;
        end
      end
    end
    return n_per;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Captures
  // ---------------------------------------------------------------------------------------
  // tport_test.capture_begin with a sync period: the port at width 2^l, framing ct, filter
  // filt and TP_SYNC_PERIOD period; the on-chip sink (REPL_FILTER_SRAM 0x1FF) read while it
  // runs; on the cores of cmask commit-log programs (progs) or, for "dense:<n>", n events of
  // gen_dense (every slot a discontinuity: far more trace per event); the dma profile on the
  // taps of tmask; the streams loaded, not yet driven.
  task capture_begin_period(int unsigned l, int unsigned ct, logic [8:0] filt, bit [3:0] cmask,
                            string progs[4], bit [3:0] tmask, logic [31:0] period);
    int unsigned modes[4];
    env.clear_expect();
    env.wr(env.A_FUN_CTRL, 0);
    env.wr(A_REPL_FILTER_SRAM, 32'h1FF);
    tp_start(l, ct, filt, 0, 0, period);
    cap_start(64);
    env.start_capture(0);
    env.start_drain();
    if (cmask != 0) env.enable_cores(cmask);
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "dma");
      modes[j] = (j % 2 == 0) ? 5 : 4;
    end
    if (tmask != 0) bus_enable(tmask, modes, 0);
    for (int c = 0; c < env.num_cores; c++) begin
      if (!cmask[c]) continue;
      if (progs[c].substr(0, 5) == "dense:")
        gen_dense(c, progs[c].substr(6, progs[c].len() - 1).atoi(), env.seed * 13 + c + 1);
      else env.load_prog(c, progs[c]);
      env.rt[c].fill_pct = 100;
      env.rt[c].bubble_pct = 0;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Stops
  // ---------------------------------------------------------------------------------------
  // Stop with flush of the port, the on-chip sink (mode 0) and the memory sink (mode 0) at
  // once (retirement quiet; the model and the expectation are told one flush with SYNC);
  // waits until each has stopped, the port is drained and every memory burst answered.
  task stop_three();
    logic [31:0] st;
    int unsigned polls;
    for (int c = 0; c < env.num_cores; c++) env.note_flush(c, 1);
    env.wr(A_TP_CTRL, ctrl | (1 << C_STOP));
    env.wr(env.A_SINK_CTRL, 32'h9);
    env.wr(env.A_MSINK_CTRL, 32'h9);
    wait_status(S_STOPPED, 1, st);
    if (!st[S_STOP_FLUSH]) tp_fail($sformatf("TP_STATUS %08h: STOP_FLUSH not set", st));
    wait_status(S_DRAINED, 1, st);
    polls = 0;
    do begin
      env.rd(env.A_SINK_STATUS, st);
      polls++;
      if (polls > 4000) tp_fail($sformatf("SINK_STATUS %08h: not stopped", st));
    end while (!st[3]);
    polls = 0;
    do begin
      env.rd(env.A_MSINK_STATUS, st);
      polls++;
      if (polls > 4000) tp_fail($sformatf("MSINK_STATUS %08h: not stopped or still busy", st));
    end while (!st[3] || st[6]);
    tcov.sample_end(tport_coverage::E_FLUSH, ctl);
  endtask
endclass

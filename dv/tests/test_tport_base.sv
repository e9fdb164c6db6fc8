// tport_test: base of the trace-port tests of tb_dts (doc/tport.rst). It programs frame 10,
// captures the pins with tport_capture (started at a random port cycle) and rebuilds the
// port's byte stream with tport_decoder, and checks what the page decides:
// - the port's data words against the on-chip sink's copy of the same run, filtered by the
//   reference of the port's source filter (repl_filter_model; the sink's filter at 0x1FF),
//   word for word, none lost or repeated;
// - the port's stream through stream_decoder and the environment's full check (pc sequence
//   of each core against its commit log, every packet against the model) and, for the taps
//   traced, the bus checks of test_bus_base; sources the port filter drops have no packet;
// - TP_STATUS (ACTIVE, STOPPED, TRIGGERED, STOP_FLUSH, STOP_TRIG, DRAINED, TP_ON, STOP_PEND)
//   and TP_BYTES (W / 8 per data word the agent saw).
class tport_test #(
  int RW = 2
) extends test_bus_base #(RW);
  // Frame 10 (doc/tport.rst, Registers)
  localparam logic [16:0] A_TP_CTRL = 17'h0A000;
  localparam logic [16:0] A_TP_STATUS = 17'h0A004;
  localparam logic [16:0] A_TP_BYTES = 17'h0A008;
  localparam logic [16:0] A_TP_SYNC_PERIOD = 17'h0A00C;
  localparam logic [16:0] A_TP_POST_COUNT = 17'h0A010;
  localparam logic [16:0] A_TP_PAT_COUNT = 17'h0A014;
  localparam logic [16:0] A_TP_TRIGGER = 17'h0A018;
  localparam logic [16:0] A_TP_CONFIG = 17'h0A01C;
  localparam logic [16:0] A_REPL_FILTER_SRAM = 17'h0A020;
  localparam logic [16:0] A_REPL_FILTER_MEM = 17'h0A024;
  localparam logic [16:0] A_REPL_FILTER_TPORT = 17'h0A028;
  // TP_CTRL fields
  localparam int unsigned C_EN = 0;
  localparam int unsigned C_STOP = 1;
  localparam int unsigned C_CTL = 2;
  localparam int unsigned C_TRIG_STOP = 3;
  localparam int unsigned C_WIDTH = 4;
  localparam int unsigned C_PAT_EN = 8;
  localparam int unsigned C_PAT_SEL = 9;
  localparam int unsigned C_PAT_CONT = 11;
  // TP_STATUS bits
  localparam int unsigned S_ACTIVE = 0;
  localparam int unsigned S_STOPPED = 1;
  localparam int unsigned S_TRIGGERED = 2;
  localparam int unsigned S_STOP_FLUSH = 3;
  localparam int unsigned S_STOP_TRIG = 4;
  localparam int unsigned S_PAT_DONE = 5;
  localparam int unsigned S_DRAINED = 6;
  localparam int unsigned S_TP_ON = 7;
  localparam int unsigned S_STOP_PEND = 8;

  tport_capture      tpc;
  tport_decoder      tdec;
  repl_filter_model  fmodel;
  tport_coverage     tcov;
  int unsigned       tp_max_w;   // TP_MAX_W of the bench
  int unsigned       max_lw;     // log2(TP_MAX_W)
  int unsigned       nb;         // bytes per port word
  int unsigned       lw;         // TP_CTRL.WIDTH of the current capture
  int unsigned       w;          // 2^lw
  int unsigned       ctl;        // TP_CTRL.CTL
  logic [31:0]       ctrl;       // TP_CTRL value written (EN and configuration)
  logic [8:0]        tp_filt;    // REPL_FILTER_TPORT
  byte unsigned      sink_raw[$];  // the on-chip sink's stream of the last capture
  byte unsigned      port_exp[$];  // the port's words by the filter reference

  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w);
    super.new(env, name);
    this.tpc = tpc;
    this.tp_max_w = tp_max_w;
    tdec = new();
    fmodel = new();
    tcov = new();
    nb = env.funnel_w / 8;
    max_lw = $clog2(tp_max_w);
  endfunction

  function void tp_fail(string e);
    env.fail({name, ": ", e});
  endfunction

  // Port words of a 48-byte pattern.
  function int unsigned pat_words();
    return 48 / nb;
  endfunction

  // Port cycles of one port word at width 2^l.
  function int unsigned word_cycles(int unsigned l);
    return env.funnel_w / (2 * (1 << l));
  endfunction

  task wait_tp(int unsigned n);
    repeat (n) @(negedge tpc.vif.clk);
  endtask

  // TP_CONFIG against the bench's parameters.
  task check_config();
    logic [31:0] v;
    env.rd(A_TP_CONFIG, v);
    if (v[4:0] != tp_max_w || v[15:8] != env.funnel_w || v[23:16] != 16 || v[31:24] != pat_words())
      tp_fail($sformatf(
              "TP_CONFIG %08h: expected TP_MAX_W %0d, FUNNEL_W %0d, depth 16, %0d %s",
              v,
              tp_max_w,
              env.funnel_w,
              pat_words(),
              "pattern words"
              ));
  endtask

  // Reads TP_STATUS until bit b equals val (at most n reads).
  task wait_status(int unsigned b, bit val, output logic [31:0] st, input int unsigned n = 4000);
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(A_TP_STATUS, st);
      polls++;
      if (polls > n) tp_fail($sformatf("TP_STATUS %08h: bit %0d not %0d", st, b, val));
    end while (st[b] != val);
  endtask

  // Clears EN and waits until the trace side sees the port off (TP_ON 0), so the
  // configuration can be written.
  task tp_off();
    logic [31:0] st;
    env.wr(A_TP_CTRL, 0);
    wait_status(S_TP_ON, 0, st);
  endtask

  // Programs a capture (the port off first) and sets EN with the configuration in the same
  // write; waits for TP_ON. The capture agent is told the width.
  task tp_start(int unsigned lw_i, int unsigned ctl_i, logic [8:0] filt, bit trig_stop = 0,
                logic [31:0] post = 0, logic [31:0] period = 8192);
    logic [31:0] st;
    tp_off();
    lw = lw_i;
    w = 1 << lw;
    ctl = ctl_i;
    tp_filt = filt;
    env.wr(A_TP_SYNC_PERIOD, period);
    env.wr(A_TP_POST_COUNT, post);
    env.wr(A_REPL_FILTER_TPORT, 32'(filt));
    ctrl = (32'(lw) << C_WIDTH) | (32'(ctl) << C_CTL) | (32'(trig_stop) << C_TRIG_STOP) | 1;
    env.wr(A_TP_CTRL, ctrl);
    wait_status(S_TP_ON, 1, st);
    tpc.w = w;
    tcov.sample_cfg(lw, ctl, filt);
  endtask

  // Starts the agent after a random number of port cycles (0 .. max).
  task cap_start(int unsigned max);
    wait_tp($urandom_range(max, 0));
    tpc.start();
  endtask

  // Stops the agent after enough cycles for the port's idle pattern (or idle cycles) to follow
  // its last data word, and decodes the capture.
  task cap_decode();
    string e;
    wait_tp((pat_words() + 4) * word_cycles(lw) + 64);
    tpc.stop();
    e = tdec.decode(tpc, w, ctl, env.funnel_w);
    if (e != "") tp_fail({"port decoder: ", e});
    $display("%s: port w %0d %s: %0d cycles, %0d data words, %0d markers, %0d fill words, %0d %s",
             name, w, ctl ? "control pin" : "continuous", tpc.rise.size(), tdec.n_words,
             tdec.pat_kind.size(), tdec.n_fill, tdec.n_idle_cyc, "idle cycles");
  endtask

  // The rest of the on-chip sink read during a capture (the capture stopped), whole into
  // sink_raw.
  task read_sink_rest();
    env.sdec.drain();
    env.draining = 0;
    sink_raw = env.sdec.raw;
  endtask

  // TP_BYTES against the data words the agent saw.
  task check_bytes();
    logic [31:0] v;
    env.rd(A_TP_BYTES, v);
    if (v != 32'(tdec.n_words * nb))
      tp_fail($sformatf(
              "TP_BYTES %0d, the port sent %0d data words of %0d bytes", v, tdec.n_words, nb));
  endtask

  // The port's words (from the first of the capture) against the reference of the filtered
  // sink stream: exactly equal, or with prefix set the first words of it.
  function void compare_port(bit prefix = 0);
    fmodel.reset();
    fmodel.filter(sink_raw, nb, tp_filt, port_exp);
    $display("%s: sink %0d bytes, port reference %0d bytes (%0d words left out, %0d bytes %s",
             name, sink_raw.size(), port_exp.size(), fmodel.n_omitted, fmodel.n_replaced,
             "replaced), port ", tdec.bytes.size());
    if (!prefix && tdec.bytes.size() != port_exp.size())
      tp_fail($sformatf(
              "the port sent %0d data bytes, the filtered sink stream has %0d",
              tdec.bytes.size(),
              port_exp.size()
              ));
    if (tdec.bytes.size() > port_exp.size())
      tp_fail($sformatf(
              "the port sent %0d data bytes, more than the filtered sink stream's %0d",
              tdec.bytes.size(),
              port_exp.size()
              ));
    foreach (tdec.bytes[i])
    if (tdec.bytes[i] != port_exp[i])
      tp_fail($sformatf(
              "port data byte %0d (word %0d) is %02h, the filtered sink stream has %02h",
              i,
              i / nb,
              tdec.bytes[i],
              port_exp[i]
              ));
  endfunction

  // Per source: the packets of the sink stream and of the port stream (both decoded by
  // stream_decoder) are the same for every source the port filter passes, in order.
  function void compare_sources();
    string e;
    string sink_pk[9][$];
    e = env.sdec.decode(sink_raw, 0);
    if (e != "") tp_fail({"sink stream: stream decoder: ", e});
    for (int s = 0; s < 9; s++)
    foreach (env.sdec.pkts[s][i]) sink_pk[s].push_back(env.sdec.pkts[s][i].sprint());
    env.sdec.pad_after_sync = (tp_filt != 9'h1FF);
    e = env.sdec.decode(tdec.bytes, 0);
    if (e != "") tp_fail({"port stream: stream decoder: ", e});
    for (int s = 0; s < 9; s++) begin
      if (!tp_filt[s]) continue;
      if (env.sdec.pkts[s].size() != sink_pk[s].size())
        tp_fail($sformatf(
                "source %0d: %0d packets on the port, %0d in the sink",
                s,
                env.sdec.pkts[s].size(),
                sink_pk[s].size()
                ));
      foreach (env.sdec.pkts[s][i]) begin
        string a;
        string b;
        a = env.sdec.pkts[s][i].sprint();
        b = sink_pk[s][i];
        // Offsets differ between the two streams: compared without them.
        if (strip_ofs(a) != strip_ofs(b))
          tp_fail($sformatf("source %0d packet %0d: port %s, sink %s", s, i, a, b));
      end
    end
    $display("%s: packets of the port's sources equal the sink's", name);
  endfunction

  // A packet's sprint() without its "@offset" field.
  function string strip_ofs(string p);
    int at;
    int sp;
    at = -1;
    for (int i = 0; i < p.len(); i++)
    if (p[i] == "@") begin
      at = i;
      break;
    end
    if (at < 0) return p;
    sp = at;
    while (sp < p.len() && p[sp] != ":") sp++;
    return {p.substr(0, at - 1), p.substr(sp, p.len() - 1)};
  endfunction

  // The first pattern of a capture that began before the funnel (continuous framing) is a
  // TP_SYNC after fill words only; in control-pin framing no data beat precedes the first
  // idle cycle.
  function void check_start();
    if (tdec.aligned_cyc < 0) tp_fail("the capture never aligned");
    if (ctl == 0) begin
      if (tdec.pat_kind[0] != tport_decoder::K_SYNC || tdec.pat_word[0] != 0)
        tp_fail($sformatf(
                "first pattern kind %0d after %0d data words, expected TP_SYNC first",
                tdec.pat_kind[0],
                tdec.pat_word[0]
                ));
      if (tdec.pre_nonzero != 0)
        tp_fail($sformatf("%0d words before the first TP_SYNC are not fill words", tdec.pre_nonzero
                ));
    end else if (tdec.pre_beats != 0) begin
      tp_fail($sformatf("%0d data beats before the first idle cycle", tdec.pre_beats));
    end
  endfunction

  // Stop with flush of the port together with the on-chip sink (mode 0), the model and the
  // expectation told one flush with SYNC (the replicator merges the two requests). Checks
  // STOP_PEND while pending and the final status.
  task stop_both();
    logic [31:0] st;
    logic [31:0] c;
    for (int cc = 0; cc < env.num_cores; cc++) env.note_flush(cc, 1);
    env.wr(A_TP_CTRL, ctrl | (1 << C_STOP));
    env.wr(env.A_SINK_CTRL, 32'h9);
    env.rd(A_TP_CTRL, c);
    env.rd(A_TP_STATUS, st);
    if (!st[S_STOPPED] && (!c[C_STOP] || !st[S_STOP_PEND]))
      tp_fail($sformatf("TP_CTRL %08h TP_STATUS %08h: stop with flush not pending", c, st));
    wait_status(S_STOPPED, 1, st);
    begin
      int unsigned polls;
      polls = 0;
      do begin
        env.rd(env.A_SINK_STATUS, c);
        polls++;
        if (polls > 4000) tp_fail($sformatf("SINK_STATUS %08h: not stopped", c));
      end while (!c[3]);
    end
    wait_status(S_DRAINED, 1, st);
    env.rd(A_TP_CTRL, c);
    if (c[C_STOP] || st[S_STOP_PEND])
      tp_fail($sformatf("TP_CTRL %08h TP_STATUS %08h: STOP still pending after the stop", c, st));
    if (st[S_ACTIVE] || !st[S_STOP_FLUSH] || st[S_STOP_TRIG] || !st[S_TP_ON])
      tp_fail($sformatf(
              "TP_STATUS %08h after a stop with flush (expected STOPPED, STOP_FLUSH, %s",
              st,
              "DRAINED, TP_ON, not ACTIVE, not STOP_TRIG)"
              ));
    tcov.sample_end(tport_coverage::E_FLUSH, ctl);
  endtask

  // One capture through the port and the on-chip sink at once: port at width 2^l, framing
  // ct, port filter filt; cores of cmask run progs, taps of tmask the dma profile in modes;
  // the sink is read during the capture (piece events per core between reads). Stop with
  // flush of both; then the port's words against the filtered sink stream, the port's stream
  // through the full check for the sources its filter passes, TP_BYTES and TP_STATUS.
  task capture_port(int unsigned l, int unsigned ct, logic [8:0] filt, bit [3:0] cmask,
                    string progs[4], bit [3:0] tmask, int unsigned piece, bit allow_ovf,
                    bit end_at_end = 1);
    capture_begin(l, ct, filt, cmask, progs, tmask);
    if (tmask != 0) run_pieces_bus(cmask, tmask, piece);
    else run_pieces(cmask, piece);
    stop_both();
    capture_end_flush(cmask, tmask, allow_ovf, end_at_end);
  endtask

  // First part of capture_port: everything up to the streams loaded in the BFMs.
  task capture_begin(int unsigned l, int unsigned ct, logic [8:0] filt, bit [3:0] cmask,
                     string progs[4], bit [3:0] tmask);
    int unsigned modes[4];
    env.clear_expect();
    env.wr(env.A_FUN_CTRL, 0);
    env.wr(A_REPL_FILTER_SRAM, 32'h1FF);
    tp_start(l, ct, filt);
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
      if (progs[c].substr(0, 6) == "random:") begin
        env.rt[c].gen_random(progs[c].substr(7, progs[c].len() - 1).atoi(), env.seed * 31 + c + 1);
      end else begin
        env.load_prog(c, progs[c]);
        env.rt[c].fill_pct = 100;
        env.rt[c].bubble_pct = 0;
      end
    end
  endtask

  // Last part of capture_port, after the stop with flush of both.
  task capture_end_flush(bit [3:0] cmask, bit [3:0] tmask, bit allow_ovf, bit end_at_end = 1);
    bit [3:0] pc_mask;
    bit [3:0] pt_mask;
    logic [8:0] filt;
    filt = tp_filt;
    cap_decode();
    check_start();
    check_bytes();
    read_sink_rest();
    compare_port();
    compare_sources();
    // The port's stream: the full check for the sources its filter passes.
    pc_mask = cmask & filt[3:0];
    pt_mask = tmask & filt[7:4];
    env.sdec.take_bytes(tdec.bytes, 0);
    env.sdec.pad_after_sync = (filt != 9'h1FF);
    if (pc_mask != 0) begin
      env.check_capture(pc_mask, 0, end_at_end, 0, allow_ovf);
      for (int c = 0; c < env.num_cores; c++)
      if (pc_mask[c] && env.idec[c].n_overflow == 0 &&
          env.idec[c].pcs.size() != env.rt[c].retired_pcs.size())
        tp_fail($sformatf(
                "core %0d: %0d pcs rebuilt from the port, the program retires %0d",
                c,
                env.idec[c].pcs.size(),
                env.rt[c].retired_pcs.size()
                ));
    end else begin
      string e;
      e = env.sdec.decode(env.sdec.raw, 0);
      if (e != "") tp_fail({"port stream: stream decoder: ", e});
    end
    for (int s = 0; s < 9; s++)
      if (!filt[s] && env.sdec.pkts[s].size() != 0)
        tp_fail($sformatf(
                "source %0d is filtered out of the port but has %0d packets in it",
                s,
                env.sdec.pkts[s].size()
                ));
    env.sdec.pad_after_sync = 0;
    if (pt_mask != 0) check_bus(pt_mask, 1);
    if (tmask != 0) bus_disable(tmask);
    if (cmask != 0) env.disable_cores(cmask);
  endtask
endclass

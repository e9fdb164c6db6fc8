// test_pwr_base: base of the power and clock controller tests of tb_dts (doc/pwr.rst). It
// holds the SoC's Q-Channel controllers (q[i] core i, q[SYS] the subsystem: env.qcore,
// env.qsys), the frame 7 addresses, and watchers that time what the specification bounds:
// - every rising edge of trace_clk_i (latencies are counted in trace edges);
// - per core, the core-clock edge at which the DUT took its last valid retirement slot;
// - per channel, each QREQn fall, QACCEPTn fall and QDENY rise; at each QACCEPTn fall of a
//   core, the funnel words taken so far (env.fun_word_t) and the packets the core's
//   encoder had handed to its packetizer (env.tapq), so that check_accept_words can prove
//   that the accept came after the core's last packet left the funnel.
// Helpers: a core quiesce with the clock check of Q_STOPPED (core_gclk[i] and the gates
// behind it have no edge), a subsystem quiesce with the idle-window check (no edge on any
// clock the block gates; the root clocks and TCK run), frame 7 reads, and a check of the
// accept and deny counters against the controllers' counts. Every capture of a power test
// also enables the system source and checks each PKT_RUNCTL packet against the cores'
// run-control pin events (dts_env.rc_check).
class test_pwr_base #(
  int RW = 2
) extends dts_test #(RW);
  // Frame 7 (doc/pwr.rst, Registers)
  localparam logic [16:0] A_PWR_CTRL = 17'h07000;
  localparam logic [16:0] A_PWR_WAKE_EN = 17'h07004;
  localparam logic [16:0] A_PWR_TIMEOUT = 17'h07008;
  localparam logic [16:0] A_PWR_SRC_IDLE = 17'h0700C;
  localparam logic [16:0] A_PWR_STATUS = 17'h07010;
  localparam logic [16:0] A_PWR_QREQ = 17'h07014;
  localparam logic [16:0] A_PWR_CORE_CNT = 17'h07020;
  localparam logic [16:0] A_PWR_SYS_CNT = 17'h07030;
  // Frame 6, run control of core i (doc/ctm.rst, Registers)
  localparam logic [16:0] A_RC_CMD0 = 17'h06104;
  localparam logic [16:0] A_RC_STATUS0 = 17'h06108;
  localparam int SYS = 4;  // channel index of the subsystem

  typedef qch_ctrl_model::qres_e qres_e;

  qch_ctrl_model q[5];
  time           trace_edge_t[$];  // rising edges of trace_clk_i, the latest TRACE_KEEP
  time           last_ret_t[4];    // edge at which core c's last valid slot was taken
  time           req_t[5][$];      // QREQn falls
  time           acc_t[5][$];      // QACCEPTn falls
  time           acc_ret_t[5][$];  // last_ret_t of the core at each accept
  int unsigned   acc_words[5][$];  // funnel words taken before each accept
  int unsigned   acc_pkts[5][$];   // packets the core had handed over at each accept
  time           deny_t[5][$];     // QDENY rises
  bit            watching = 0;
  int unsigned   n_ch;             // channels: cores, then the subsystem at SYS
  string         cfg_name;

  localparam int unsigned TRACE_KEEP = 200000;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    cfg_name = (env.num_cores == 4) ? "main" : "smallest";
    // Every capture enables the system source and checks its PKT_RUNCTL packets.
    env.rc_check = 1;
  endfunction

  // Takes the controllers and starts the watchers (call first in run()).
  task setup();
    for (int c = 0; c < env.num_cores; c++) q[c] = env.qcore[c];
    q[SYS] = env.qsys;
    for (int c = 0; c < 4; c++) last_ret_t[c] = 0;
    if (watching) return;
    watching = 1;
    fork
      watch_trace();
    join_none
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      fork
        watch_core(cc);
        watch_qch(cc);
      join_none
    end
    fork
      watch_qch(SYS);
    join_none
  endtask

  protected task watch_trace();
    forever begin
      @(posedge env.ctl.trace_clk);
      trace_edge_t.push_back($time);
      if (trace_edge_t.size() > TRACE_KEEP) void'(trace_edge_t.pop_front());
    end
  endtask

  // The DUT takes the slots at a rising core-clock edge; read before the BFM's update.
  protected task watch_core(int c);
    forever begin
      @(posedge env.cvif[c].clk);
      if (env.rvif[c].valid != 0) last_ret_t[c] = $time;
    end
  endtask

  protected function int unsigned pkts_handed(int c);
    int unsigned n;
    n = 0;
    foreach (env.tapq[c][i]) if (!(env.tapq[c][i].m.nbytes == 0 && env.tapq[c][i].m.flush)) n++;
    return n;
  endfunction

  protected task watch_qch(int ch);
    virtual qch_if v;
    v = q[ch].vif;
    fork
      forever begin
        @(negedge v.qreq_n);
        if (env.ctl.rst_n === 1'b1 && v.qreq_n === 1'b0) req_t[ch].push_back($time);
      end
      forever begin
        @(negedge v.qaccept_n);
        if (env.ctl.rst_n === 1'b1 && v.qaccept_n === 1'b0) begin
          acc_t[ch].push_back($time);
          acc_ret_t[ch].push_back((ch < 4) ? last_ret_t[ch] : 0);
          acc_words[ch].push_back(env.fun_word_t.size());
          acc_pkts[ch].push_back((ch < 4) ? pkts_handed(ch) : 0);
        end
      end
      forever begin
        @(posedge v.qdeny);
        if (env.ctl.rst_n === 1'b1 && v.qdeny === 1'b1) deny_t[ch].push_back($time);
      end
    join_none
  endtask

  // Rising trace_clk_i edges in (a, b].
  function int unsigned trace_edges(time a, time b);
    int unsigned n;
    n = 0;
    for (int i = trace_edge_t.size() - 1; i >= 0; i--) begin
      if (trace_edge_t[i] <= a) break;
      if (trace_edge_t[i] <= b) n++;
    end
    if (trace_edge_t.size() != 0 && trace_edge_t[0] > a && trace_edge_t.size() >= TRACE_KEEP)
      env.fail("trace_edges: the interval is older than the edges kept");
    return n;
  endfunction

  function string st_name(int ch);
    return (ch == SYS) ? "subsystem" : $sformatf("core %0d", ch);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stimulus: one stream per core, driven in slices, so that consecutive pieces stay a
  // legal retirement sequence without a flush between them.
  // ---------------------------------------------------------------------------------------
  typedef retire_bfm#(RW)::slot_t slot_t;
  slot_t       full_q[4][$];
  int unsigned full_at[4];

  function void gen_full(int c, int unsigned n, int unsigned seed, int unsigned bubble_pct = 20);
    env.rt[c].gen_random(n, seed);
    env.rt[c].bubble_pct = bubble_pct;
    full_q[c] = env.rt[c].events;
    full_at[c] = 0;
  endfunction

  // Loads the next n events of core c's stream into its BFM (fewer at the end).
  function void next_slice(int c, int unsigned n);
    env.rt[c].events.delete();
    for (int unsigned i = full_at[c]; i < full_at[c] + n && i < full_q[c].size(); i++)
    env.rt[c].events.push_back(full_q[c][i]);
    full_at[c] += env.rt[c].events.size();
    env.rt[c].done = 0;
  endfunction

  // Drives the next slice of n events on every core of mask, all at once.
  task run_slices(bit [3:0] mask, int unsigned n);
    for (int c = 0; c < env.num_cores; c++) if (mask[c]) next_slice(c, n);
    env.run_cores(mask);
  endtask

  // Traffic of dense discontinuities (every slot a jump, so that pieces concatenate legally)
  // on the cores of mask, n events each at a time, until the funnel output has taken no word
  // for 100 trace cycles, with the memory-sink slave stopped by the caller.
  task fill_until_stalled(int unsigned seed, bit [3:0] mask, int unsigned n = 40);
    int unsigned n0;
    for (int k = 0; k < 400; k++) begin
      for (int c = 0; c < env.num_cores; c++) begin
        if (!mask[c]) continue;
        gen_dense(c, n, seed * 97 + k * 4 + c + 1);
        env.rt[c].bubble_pct = 30;
      end
      env.run_cores(mask);
      n0 = env.fun_word_t.size();
      repeat (100) @(posedge env.ctl.trace_clk);
      if (env.fun_word_t.size() == n0) return;
    end
    env.fail("the funnel output never stalled with the memory-sink slave stopped");
  endtask

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  function logic [16:0] core_cnt_addr(int c);
    return A_PWR_CORE_CNT + 17'(4 * c);
  endfunction

  // PWR_CORE_CNT and PWR_SYS_CNT against the controllers' counts since the last reset
  // (base_acc/base_deny: counts at that reset, per channel).
  task check_counters(int unsigned base_acc[5], int unsigned base_deny[5]);
    logic [31:0] d;
    for (int ch = 0; ch < 5; ch++) begin
      int unsigned ea;
      int unsigned ed;
      if (ch < 4 && ch >= int'(env.num_cores)) continue;
      ea = (q[ch].n_accept - base_acc[ch]) % 256;
      ed = (q[ch].n_deny - base_deny[ch]) % 256;
      env.rd((ch == SYS) ? A_PWR_SYS_CNT : core_cnt_addr(ch), d);
      if (d[7:0] != ea || d[15:8] != ed || d[31:16] != 0)
        env.fail($sformatf(
                 "%s counter %08h: expected %0d accepts, %0d denies", st_name(ch), d, ea, ed));
    end
  endtask

  // Waits until PWR_STATUS shows every channel in Q_RUN (the quasi-static registers may be
  // written then).
  task wait_all_run();
    logic [31:0] st;
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(A_PWR_STATUS, st);
      polls++;
      if (polls > 200) env.fail($sformatf("PWR_STATUS %08h: a channel is not in Q_RUN", st));
    end while (st[9:0] != 0);
  endtask

  // ---------------------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------------------
  // Edges of a named clock in the window; a name that is not connected fails.
  function longint edges_of(string nm);
    longint n;
    n = env.cmon.count_of(nm);
    if (n < 0) begin
      $display("%s", env.cmon.report());
      env.fail({"clock monitor: no clock named ", nm});
    end
    return n;
  endfunction

  // The clocks behind core c's root gate: the gate itself, the encoder's gate and the
  // trigger's comparator slices of the core.
  function void core_gated_names(int c, ref string nms[$]);
    string g;
    string e;
    string t;
    g = $sformatf("core_gclk[%0d]", c);
    e = $sformatf("ite[%0d]", c);
    t = $sformatf("trig_core%0d_", c);
    nms.delete();
    for (int k = 0; k < env.cmon.n_clocks(); k++) begin
      string nm;
      nm = env.cmon.names[k];
      if (nm == g || nm == e || nm.substr(0, t.len() - 1) == t) nms.push_back(nm);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Quiesce helpers
  // ---------------------------------------------------------------------------------------
  // Quiesce of core c with its retirement quiet: the model is told of the flush with SYNC
  // that the quiesce makes; after an accept, optionally the SoC stops the core clock, and
  // over stay controller cycles no clock behind the core's root gate may toggle (from the
  // fourth core edge after the accept). Returns in Q_RUN with the result of the request.
  task quiesce_core(int c, bit stop_clk, int unsigned stay, output qres_e res);
    qres_e r2;
    env.note_flush(c, 1);
    q[c].request(res);
    if (res == qch_ctrl_model::QRES_ACCEPT) begin
      string nms[$];
      if (stop_clk) q[c].stop_clock();
      else q[c].wait_cycles(4);
      core_gated_names(c, nms);
      env.cmon.start();
      q[c].wait_cycles(stay);
      env.cmon.stop();
      foreach (nms[i]) begin
        if (edges_of(nms[i]) != 0)
          env.fail(
            $sformatf(
            "core %0d quiesced: %0d edges of %s in %0d cycles", c, edges_of(nms[i]), nms[i], stay));
      end
      if (!stop_clk && edges_of($sformatf("core_clk_i[%0d]", c)) == 0)
        env.fail($sformatf("core %0d quiesced: its input clock did not run", c));
    end else if (res == qch_ctrl_model::QRES_DENY) begin
      q[c].wait_cycles(q[c].rand_range(1, 8));
    end
    if (res != qch_ctrl_model::QRES_RESET) q[c].exit(r2);
  endtask

  // Every accept of core c since the capture started: the core's packets handed over before
  // the accept are all inside words the funnel output had handed to the sinks before it
  // (the word holding the last byte of the last such packet was taken earlier). Needs the
  // capture decoded (check_capture) from word 0, with env.fun_rec set from its start.
  function void check_accept_words(int c, int unsigned first_acc = 0);
    int unsigned wb;
    wb = env.funnel_w / 8;
    for (int k = first_acc; k < acc_t[c].size(); k++) begin
      int unsigned np;
      int unsigned last_byte;
      int unsigned w;
      np = acc_pkts[c][k];
      if (np == 0) continue;
      if (np > env.sdec.pkts[c].size())
        env.fail($sformatf(
                 "core %0d accept %0d: %0d packets handed over, %0d in the sink",
                 c,
                 k,
                 np,
                 env.sdec.pkts[c].size()
                 ));
      last_byte = env.sdec.pkts[c][np-1].offset + env.sdec.pkts[c][np-1].nbytes - 1;
      w = last_byte / wb;
      if (w >= acc_words[c][k])
        env.fail($sformatf(
                 {
                   "core %0d accept %0d at %0t: packet %0d ends in funnel word %0d, ",
                   "but only %0d words had left the funnel"
                 },
                 c,
                 k,
                 acc_t[c][k],
                 np - 1,
                 w,
                 acc_words[c][k]
                 ));
    end
  endfunction

  // Subsystem quiesce request (retirement and register access quiet): tells the model of the
  // flush with SYNC of every traced core in flushed (a core whose funnel input is disabled
  // gets no flush: it completes at once in the funnel); returns in Q_STOPPED (accept) or
  // Q_DENIED.
  task request_sys(output qres_e res, input bit [3:0] flushed = 4'hF);
    for (int c = 0; c < env.num_cores; c++) if (flushed[c]) env.note_flush(c, 1);
    q[SYS].request(res);
  endtask

  // Idle window of n system source cycles in Q_STOPPED of the subsystem: no edge on any
  // clock the block gates, the root clocks and TCK run (the SoC has not stopped them), and
  // QACTIVE stays low unless allow_active.
  task idle_window(int unsigned n, bit allow_active = 0);
    string seen;
    longint ng;
    q[SYS].wait_cycles(4);
    env.cmon.start();
    for (int unsigned i = 0; i < n; i++) begin
      q[SYS].wait_cycles(1);
      if (!allow_active && q[SYS].vif.qactive !== 1'b0)
        env.fail($sformatf("subsystem stopped with no wake source: QACTIVE %b", q[SYS].vif.qactive
                 ));
    end
    env.cmon.stop();
    ng = env.cmon.gated_edges(seen);
    if (ng != 0) begin
      $display("%s", env.cmon.report());
      env.fail($sformatf("subsystem stopped: %0d edges of gated clocks:%s", ng, seen));
    end
    if (q[SYS].vif.clk_en === 1'b1) begin
      if (edges_of("sys_clk_i") == 0 || edges_of("trace_clk_i") == 0)
        env.fail("subsystem stopped: the system or trace input clock did not run");
    end
    if (edges_of("jtag_tck_i") == 0) env.fail("subsystem stopped: TCK did not run");
    $display("%s: idle window of %0d cycles, no gated clock edge", name, n);
  endtask
endclass

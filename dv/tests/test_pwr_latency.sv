// test_pwr_latency: the quiesce-latency target of the requirements, "Quiesce is accepted within
// 32 trace-clock cycles of the last retirement when the sink is draining", at the bench's
// stated clocks (cores 450 MHz, trace and system 400 MHz) and with nothing else eased: every
// core but the quiesced one retires at full rate throughout; both sinks capture (the on-chip
// sink from word 0, the memory sink into a 64 KiB ring, its slave always ready with 1 to 8
// cycles of write response, so the funnel output never waits).
// Captures of up to +BATCH quiesces, +ROUNDS in all. Each capture gives every core a load, its
// stream driven without a gap (the BFM is topped up while it runs): a commit log of +PROGS or a
// random stream (gen_random) at full rate, a random stream with 30 % bubbles and 70 % fill,
// dense discontinuities (every slot a jump that misses the dictionary, far above what the
// encoder sustains), or a chain (one taken branch a cycle round CHAIN_P blocks, so that its
// messages fill at one record a cycle); the mix changes from capture to capture. A quiesce: a
// random core (never one with the dense load) retires 1 to +MAXLEN more events (with 0, 30 or
// 60 % bubbles) and stops, after 1 to 100 of its cycles of streaming, or exactly 1 to 3 events
// after its previous exit (nothing or a short message open), or, on a chain, +CHAIN_L to
// +CHAIN_L + 2 events after a full message left (the open message then near its longest).
// Counting rule: t_last is the rising core-clock edge at which the DUT took the core's last
// valid slot; edge 1 is the first rising trace_clk_i edge after t_last (one at the same instant
// does not count). QREQn is driven low right after edge 1 (edge 1 samples it high) and held low
// until QACCEPTn falls. The latency is the number of rising trace_clk_i edges from edge 1 up to
// and including the edge at which QACCEPTn falls (edge 1 counts 1): an accept at edge N comes
// more than N - 1 and at most N trace cycles after the last retirement, so N <= 32 is "within
// 32 trace-clock cycles of the last retirement". Prints
//   FIGURE quiesce_latency <worst> trace cycles (<config>, worst of <n> quiesces, ...)
// and fails when the worst exceeds +TARGET (32), or when the run did not reach an empty open
// message, a flushed INST message of +COVER_LONG (31) or more payload bytes and every core
// (+COVER=0: not required). Each capture gets the full check: both sinks' bytes equal up to the
// shorter, which is checked against every core's retired stream and the reference model; the
// memory sink's bursts and ring as its tests check them; every accept after the core's last
// word left the funnel.
class test_pwr_latency #(
  int RW = 2
) extends test_pwr_base #(RW);
  typedef enum int {
    LOAD_KERNEL,  // a commit log at full rate
    LOAD_RANDOM,  // gen_random at full rate
    LOAD_BUBBLY,  // gen_random, 30 % bubbles, 70 % fill
    LOAD_DENSE,   // every slot a jump that misses the dictionary, full rate
    LOAD_CHAIN    // one taken branch a cycle round CHAIN_P one-instruction blocks
  } load_e;

  localparam int unsigned FEED_LOW = 128;  // events ahead of the BFM below which it is topped up
  localparam int unsigned FEED_ADD = 256;  // events added per top-up
  localparam int unsigned STREAM_MIN = 4096;  // events left in every stream to start a quiesce
  localparam int unsigned NBIN = 7;  // open-message length bins of the report
  localparam int unsigned CHAIN_P = 6;  // blocks of the chain (a cycle longer than the history)

  msink_test #(RW) ms;
  bit [31:0] rng;
  string progs[$];
  int unsigned prog_i;
  int unsigned target;
  int unsigned maxlen;
  // +BACKLOG=1, the run of the worst-latency bound (doc/pwr.rst, Targets and measured
  // figures): every core retires dense discontinuities (every slot a jump that misses the
  // dictionary) or, in every other capture, half the cores random streams, all at full rate,
  // so the funnel is saturated and the quiesced core's encoder is in a chain of overflow
  // restarts, its record buffer, packetizer and FIFO full, when it stops. Any core is
  // quiesced, after 20 to 200 of its cycles of streaming and 1 to +MAXLEN more events. Each
  // quiesce is checked against +BOUND (0: not checked); FIGURE quiesce_latency_backlog gives
  // the worst with the OVERFLOW messages (restarts) and packet words that the quiesced core's
  // packetizer took after edge 1; the run must reach a quiesce with +COVER_RST (5) restarts
  // after edge 1, and every core. +TARGET=0 leaves the 32-cycle target unchecked.
  bit backlog;
  int unsigned bound;  // +BOUND: the worst-latency bound checked per quiesce (0: none)

  // Driver control, per core
  bit q_want[4];  // the core is asked to stop and quiesce
  int unsigned q_len[4];  // events it retires from the request on
  int unsigned q_bub[4];  // bubble percentage of those events
  bit stop_all;  // end of a capture: every core stops
  bit parked[4];  // the core stopped for the end of the capture
  load_e load[4];
  int unsigned load_bub[4];
  int unsigned load_fill[4];
  string load_txt;

  // Results, one entry per quiesce
  int unsigned r_lat[$];
  int unsigned r_core[$];
  int unsigned r_open[$];  // payload bytes of the INST message the flush closed (0: none)
  bit r_ovf[$];  // an OVERFLOW of the quiesced core was among the messages after edge 1
  int unsigned r_rst[$];  // OVERFLOW messages the packetizer took after edge 1 (restarts)
  int unsigned r_words[$];  // packet words (markers included) of the messages after edge 1
  int unsigned chain_l;  // events after a full message of a chain before a long stop
  bit q_long[4];  // the stop waits for a full message of the chain first
  string r_load[$];

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function int unsigned rnd(int unsigned lo, int unsigned hi);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    if (hi <= lo) return lo;
    return lo + (rng % (hi - lo + 1));
  endfunction

  function string load_name(load_e l);
    case (l)
      LOAD_KERNEL: return "kernel";
      LOAD_RANDOM: return "random";
      LOAD_BUBBLY: return "bubbly";
      LOAD_CHAIN: return "chain";
      default: return "dense";
    endcase
  endfunction

  // The load of every core in capture b: all random at full rate, a mix of the kinds rotated
  // over the cores, all commit logs, the mix rotated again. One core: one kind a capture.
  function void pick_loads(int unsigned b);
    load_e kinds[5];
    kinds = '{LOAD_RANDOM, LOAD_KERNEL, LOAD_DENSE, LOAD_BUBBLY, LOAD_CHAIN};
    load_txt = "";
    for (int c = 0; c < env.num_cores; c++) begin
      case (b % 4)
        0: load[c] = LOAD_RANDOM;
        2: load[c] = LOAD_KERNEL;
        default: load[c] = kinds[(b+c)%5];
      endcase
      if (backlog) load[c] = ((b % 2 == 1) && ((c + b / 2) % 2 == 0)) ? LOAD_RANDOM : LOAD_DENSE;
      if (env.num_cores == 1) begin
        case (b % 4)
          0: load[c] = LOAD_RANDOM;
          1: load[c] = LOAD_CHAIN;
          2: load[c] = LOAD_KERNEL;
          default: load[c] = LOAD_BUBBLY;
        endcase
      end
      load_bub[c]  = (load[c] == LOAD_BUBBLY) ? 30 : 0;
      load_fill[c] = (load[c] == LOAD_BUBBLY) ? 70 : (load[c] == LOAD_CHAIN) ? 0 : 100;
      load_txt = {load_txt, (c == 0) ? "" : ","};
      case (load[c])
        LOAD_KERNEL: begin
          env.load_prog(c, progs[prog_i%progs.size()]);
          load_txt = {load_txt, progs[prog_i%progs.size()]};
          prog_i++;
        end
        LOAD_DENSE: gen_dense(c, 40000, env.seed * 7919 + b * 4 + c + 1);
        LOAD_CHAIN: begin
          logic [63:0] base;
          base = 64'h0000_0000_8010_0000 + 64'(c) * 64'h1_0000;
          env.rt[c].clear();
          for (int k = 0; k < 60000; k++)
            env.rt[c].push(base + 64'(k % CHAIN_P) * 64'h40, idl_pkg::ITYPE_BR_T, idl_pkg::PRIV_M,
                           8'h00);
        end
        default: env.rt[c].gen_random(60000, env.seed * 6151 + b * 4 + c + 1);
      endcase
      if (load[c] != LOAD_KERNEL) load_txt = {load_txt, load_name(load[c])};
      full_q[c]  = env.rt[c].events;
      full_at[c] = 0;
      env.rt[c].events.delete();
    end
  endfunction

  // Core c's BFM queue topped up from its stream (the BFM reads the queue's size every cycle).
  function void top_up(int c, int unsigned want);
    while (env.rt[c].events.size() < want && full_at[c] < full_q[c].size()) begin
      env.rt[c].events.push_back(full_q[c][full_at[c]]);
      full_at[c]++;
    end
  endfunction

  // The edge of trace_clk_i at time t, if any.
  function bit at_trace_edge(time t);
    for (int i = trace_edge_t.size() - 1; i >= 0; i--) begin
      if (trace_edge_t[i] == t) return 1;
      if (trace_edge_t[i] < t) return 0;
    end
    return 0;
  endfunction

  // Payload bytes of the INST message that the flush closed: among the messages core c's
  // packetizer took since edge 1 (from tapq index t0), the one just before the flush's last
  // message (SYNC_END, marker or OVERFLOW), or that last message itself when it is an INST
  // message with bytes. 0 when nothing was open.
  function int unsigned open_bytes(int c, int unsigned t0);
    int last;
    last = -1;
    for (int i = t0; i < env.tapq[c].size(); i++) if (env.tapq[c][i].m.flush) last = i;
    if (last < 0)
      env.fail($sformatf("core %0d: no message of the flush taken before the accept", c));
    if (env.tapq[c][last].m.mtype == idl_pkg::PKT_INST && env.tapq[c][last].m.nbytes != 0)
      return env.tapq[c][last].m.nbytes;
    if (last > int'(t0) && env.tapq[c][last-1].m.mtype == idl_pkg::PKT_INST)
      return env.tapq[c][last-1].m.nbytes;
    return 0;
  endfunction

  // Packet words (doc/pktz.rst, Packet building) of the messages core c's packetizer took from
  // tapq index t0 on, each flush marker one word more: tsn from the previous packet's
  // timestamp (6 for a SYNC, and for the first message of the capture's queue).
  function int unsigned words_after(int c, int unsigned t0);
    int unsigned n;
    int unsigned tsn;
    int ref_i;
    n = 0;
    ref_i = -1;
    for (int i = 0; i < int'(t0) && i < env.tapq[c].size(); i++)
    if (!(env.tapq[c][i].m.flush && env.tapq[c][i].m.nbytes == 0 &&
          env.tapq[c][i].m.mtype == idl_pkg::PKT_INST))
      ref_i = i;
    for (int i = t0; i < env.tapq[c].size(); i++) begin
      if (env.tapq[c][i].m.flush && env.tapq[c][i].m.nbytes == 0 &&
          env.tapq[c][i].m.mtype == idl_pkg::PKT_INST) begin
        n++;
        continue;
      end
      tsn = 6;
      if (env.tapq[c][i].m.mtype != idl_pkg::PKT_SYNC && ref_i >= 0) begin
        tsn = 0;
        for (int k = 0; k < 6; k++)
        if (env.tapq[c][i].m.ts[8*k+:8] != env.tapq[c][ref_i].m.ts[8*k+:8]) tsn = k + 1;
      end
      n += (2 + tsn + env.tapq[c][i].m.nbytes + env.funnel_w / 8 - 1) / (env.funnel_w / 8);
      if (env.tapq[c][i].m.flush) n++;
      ref_i = i;
    end
    return n;
  endfunction

  // Core c has taken its last slot at this instant: edge 1, QREQn low until QACCEPTn falls,
  // the count, a stay of 4 to 40 controller cycles, the exit.
  protected task quiesce(int c);
    virtual qch_if v;
    time t_last;
    time t_acc;
    int unsigned t0;
    int unsigned na;
    int unsigned n;
    int unsigned lat;
    int unsigned open;
    bit ovf;
    int unsigned nrst;
    int unsigned nw;
    string how;
    qres_e r2;
    v = q[c].vif;
    t_last = $time;
    env.note_flush(c, 1);
    do @(posedge env.ctl.trace_clk); while ($time <= t_last);
    if (q[c].state() != qch_ctrl_model::Q_RUN)
      env.fail($sformatf("core %0d: channel in %s before the request", c, q[c].state_name()));
    t0 = env.tapq[c].size();
    na = acc_t[c].size();
    v.qreq_n <= 1'b0;
    q[c].n_req++;
    q[c].busy = 1;
    n = 0;
    while (v.qaccept_n !== 1'b0) begin
      @(negedge env.ctl.trace_clk);
      n++;
      if (v.qdeny === 1'b1) env.fail($sformatf("core %0d: quiesce denied", c));
      if (n > 4000) env.fail($sformatf("core %0d: no accept within 4000 trace cycles", c));
    end
    q[c].n_accept++;
    if (acc_t[c].size() != na + 1)
      env.fail($sformatf("core %0d: %0d QACCEPTn falls seen", c, acc_t[c].size() - na));
    t_acc = acc_t[c][$];
    if (last_ret_t[c] != t_last)
      env.fail($sformatf(
               "core %0d: last slot at %0t, the BFM ended at %0t", c, last_ret_t[c], t_last));
    if (!at_trace_edge(t_acc))
      env.fail($sformatf("core %0d: QACCEPTn fell at %0t, not at a trace edge", c, t_acc));
    lat = trace_edges(t_last, t_acc);
    open = open_bytes(c, t0);
    ovf  = 0;
    nrst = 0;
    for (int i = t0; i < env.tapq[c].size(); i++)
      if (env.tapq[c][i].m.mtype == idl_pkg::PKT_OVERFLOW) begin
        ovf = 1;
        nrst++;
      end
    nw = words_after(c, t0);
    r_ovf.push_back(ovf);
    r_rst.push_back(nrst);
    r_words.push_back(nw);
    r_lat.push_back(lat);
    r_core.push_back(c);
    r_open.push_back(open);
    r_load.push_back(load_txt);
    how = $sformatf("%0d events", q_len[c]);
    if (q_long[c]) how = {how, " after a full message"};
    if (ovf) how = {how, ", OVERFLOW in the flush"};
    how = {how, $sformatf(", %0d restarts and %0d words after edge 1", nrst, nw)};
    $display("%0t: core %0d quiesce %0d: %0d trace cycles, open INST message %0d bytes (%s; %s)",
             $time, c, r_lat.size(), lat, open, how, load_txt);
    if (bound != 0 && lat > bound)
      env.fail(
        $sformatf(
        "core %0d: quiesce latency %0d trace cycles above the bound %0d (%s)", c, lat, bound, how));
    q[c].wait_cycles(rnd(4, 16));
    q[c].exit(r2);
    if (r2 != qch_ctrl_model::QRES_ACCEPT)
      env.fail($sformatf("core %0d: exit ended by %s", c, r2.name()));
  endtask

  // Core c's driver for one capture: streams (topped up at every falling core edge) until it is
  // asked to quiesce or the capture ends; then retires q_len more events (none at the end),
  // stops, and quiesces or parks. A request made right after an exit (back to back) gets
  // exactly q_len events from the restart.
  protected task core_loop(int c);
    forever begin
      int unsigned keep;
      int unsigned tq;
      int unsigned nw;
      // Lets the main loop decide on a back-to-back request first.
      @(negedge env.cvif[c].clk);
      tq = env.tapq[c].size();
      nw = 0;
      env.rt[c].events.delete();
      env.rt[c].done = 0;
      env.rt[c].n_driven = 0;
      env.rt[c].bubble_pct = load_bub[c];
      env.rt[c].fill_pct = load_fill[c];
      if (q_want[c] && !q_long[c]) begin
        top_up(c, q_len[c]);
        env.rt[c].bubble_pct = q_bub[c];
        fork
          env.rt[c].run();
        join_none
      end else begin
        top_up(c, FEED_ADD);
        fork
          env.rt[c].run();
        join_none
        forever begin
          @(negedge env.cvif[c].clk);
          if (stop_all) break;
          if (q_want[c] && !q_long[c]) break;
          if (q_want[c] && env.tapq[c].size() > tq) begin
            // A chain's messages close full, at one record a cycle: the stop comes q_len
            // events after the close seen here.
            if (env.tapq[c][$].m.mtype == idl_pkg::PKT_INST && env.tapq[c][$].m.nbytes >= 24) break;
            tq = env.tapq[c].size();
          end
          if (!q_want[c]) tq = env.tapq[c].size();
          if (q_want[c] && ++nw > 4000)
            env.fail($sformatf("core %0d: no full message of the chain in 4000 cycles", c));
          if (env.rt[c].done) env.fail($sformatf("core %0d: its stream ran out", c));
          if (env.rt[c].events.size() < env.rt[c].n_driven + FEED_LOW)
            top_up(c, env.rt[c].events.size() + FEED_ADD);
        end
        keep = env.rt[c].n_driven + (q_want[c] ? q_len[c] : 0);
        top_up(c, keep);
        while (env.rt[c].events.size() > keep) begin
          void'(env.rt[c].events.pop_back());
          full_at[c]--;
        end
        if (q_want[c]) env.rt[c].bubble_pct = q_bub[c];
      end
      if (q_want[c] && env.rt[c].events.size() <= env.rt[c].n_driven)
        env.fail($sformatf("core %0d: nothing left to retire before the quiesce", c));
      wait (env.rt[c].done);
      if (!q_want[c]) begin
        parked[c] = 1;
        return;
      end
      quiesce(c);
      q_want[c] = 0;
    end
  endtask

  // One capture with up to nmax quiesces; returns how many were made.
  protected task run_capture(int unsigned b, int unsigned nmax, output int unsigned nq);
    bit [3:0] mask;
    int unsigned first_acc[4];
    int unsigned prev;
    int unsigned wb;
    byte unsigned onchip[$];
    byte unsigned ring[$];
    time t0;
    time tq;
    t0 = $time;
    mask = all_cores();
    wb = env.funnel_w / 8;
    pick_loads(b);
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    for (int c = 0; c < env.num_cores; c++) first_acc[c] = acc_t[c].size();
    ms.start_msink(0, 1);
    env.enable_cores(mask);
    stop_all = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      parked[cc] = 0;
      q_want[cc] = 0;
      fork
        core_loop(cc);
      join_none
    end
    nq = 0;
    prev = 99;

    while (nq < nmax) begin
      int unsigned c;
      int unsigned k;
      bit short_left;
      bit again;
      // Right after the previous exit of the same core (its open message is then short or
      // none), or after 1 to 100 of its cycles of streaming. A core with the dense load is
      // not quiesced: its records exceed the encoder's sustained one a cycle (doc/ite.rst,
      // Latency and throughput), so its own backlog would be measured, not the quiesce.
      again = (prev < env.num_cores) && (rnd(0, 99) < 30) && !backlog;
      if (backlog) begin
        // any core: each is in the overflow chain of the saturated funnel
        c = rnd(0, env.num_cores - 1);
        q[c].wait_cycles(rnd(20, 200));
      end else if (again) begin
        c = prev;
      end else begin
        do c = rnd(0, env.num_cores - 1); while (load[c] == LOAD_DENSE);
        for (int i = 0; i < env.num_cores; i++) if (load[i] == LOAD_CHAIN && rnd(0, 99) < 50) c = i;
        q[c].wait_cycles(rnd(1, 100));
      end
      k = rnd(0, 99);
      q_long[c] = 0;
      if (backlog) q_len[c] = rnd(1, maxlen);
      else if (again && k < 50) q_len[c] = rnd(1, 3);
      else if (load[c] == LOAD_CHAIN && k < 80) begin
        q_long[c] = 1;
        q_len[c]  = chain_l + rnd(0, 2);
      end else q_len[c] = (k < 25) ? rnd(1, 3) : (k < 50) ? rnd(4, 16) : rnd(17, maxlen);
      k = rnd(0, 99);
      q_bub[c] = (k < 60 || q_long[c] || backlog) ? 0 : (k < 85) ? 30 : 60;
      q_want[c] = 1;
      wait (!q_want[c]);
      nq++;
      prev = c;
      short_left = 0;
      for (int i = 0; i < env.num_cores; i++)
      if (full_q[i].size() - full_at[i] < STREAM_MIN) short_left = 1;
      if (short_left || env.fun_word_t.size() * wb * 8 > env.sink_bytes * 3) break;
    end
    stop_all = 1;
    for (int c = 0; c < env.num_cores; c++) wait (parked[c]);
    // A stream that ended in an overflow has no SYNC_START after its OVERFLOW, so its trace
    // would end without SYNC_END (doc/ite.rst, Flush): once the encoders have drained, every
    // core retires a few more events at half rate, which are traced.
    repeat (500) @(posedge env.ctl.trace_clk);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].events.delete();
      top_up(c, 8);
      env.rt[c].bubble_pct = 50;
      env.rt[c].fill_pct = 100;
    end
    env.run_cores(mask);
    tq = $time;
    // Both sinks hold the funnel's stream from word 0; the shorter must hold every core's
    // whole trace (as test_msink_both checks).
    ms.read_both_sinks(onchip, ring, name, "");
    $display("%s: capture %0d (loads %s): %0d quiesces, on-chip sink %0d bytes, ring %0d bytes",
             name, b, load_txt, nq, onchip.size(), ring.size());
    $display("%s: capture %0d: started %0t, quiesces done %0t, read %0t", name, b, t0, tq, $time);
    if (onchip.size() < ring.size()) env.sdec.take_bytes(onchip, 0);
    else env.sdec.take_bytes(ring, 0);
    env.check_capture(mask, 0, 1, 0, 1);
    for (int c = 0; c < env.num_cores; c++) check_accept_words(c, first_acc[c]);
    env.disable_cores(mask);
  endtask

  function int unsigned bin_of(int unsigned open);
    if (open == 0) return 0;
    if (open <= 8) return 1;
    if (open <= 16) return 2;
    if (open <= 24) return 3;
    if (open <= 30) return 4;
    if (open == 31) return 5;
    return 6;
  endfunction

  virtual task run();
    int unsigned rounds;
    int unsigned batch;
    int unsigned b;
    int unsigned nq;
    int unsigned worst;
    int unsigned worst_no;
    int unsigned wi;
    int unsigned best;
    int unsigned sum;
    int unsigned bin_n[NBIN];
    int unsigned bin_w[NBIN];
    int unsigned core_n[4];
    int unsigned core_w[4];
    string bin_txt[NBIN];
    int unsigned cover_long;
    int unsigned n_long;
    int unsigned rst_max;
    int unsigned words_max;
    string s;
    setup();
    rounds = arg_int("ROUNDS", 48);
    batch = arg_int("BATCH", 12);
    maxlen = arg_int("MAXLEN", 64);
    target = arg_int("TARGET", 32);
    chain_l = arg_int("CHAIN_L", 53);
    cover_long = arg_int("COVER_LONG", 31);
    backlog = arg_int("BACKLOG", 0) != 0;
    bound = arg_int("BOUND", 0);
    rng = 32'h9E37_79B9 ^ (env.seed * 32'h0001_0DCD + 1);
    split(arg_str("PROGS", "crc32,fir,fsm,matmul,memcpy,sort"), progs);
    if (progs.size() == 0) env.fail("no program in +PROGS");
    prog_i = env.seed;
    ms = new(env, name);
    env.mem.b_lat_min = 1;
    env.mem.b_lat_max = 8;
    env.mem.aw_ready_pct = 100;
    env.mem.w_ready_pct = 100;
    env.mem.aw_stall_period = 0;
    env.mem.w_stall_period = 0;
    b = 0;
    while (r_lat.size() < rounds) begin
      run_capture(b, (rounds - r_lat.size() < batch) ? rounds - r_lat.size() : batch, nq);
      b++;
    end
    bin_txt = '{"none", "1 to 8", "9 to 16", "17 to 24", "25 to 30", "31", "32"};
    worst = 0;
    worst_no = 0;
    wi = 0;
    best = '1;
    sum = 0;
    foreach (bin_n[i]) begin
      bin_n[i] = 0;
      bin_w[i] = 0;
    end
    foreach (core_n[i]) begin
      core_n[i] = 0;
      core_w[i] = 0;
    end
    foreach (r_lat[i]) begin
      int unsigned k;
      if (r_lat[i] > worst) begin
        worst = r_lat[i];
        wi = i;
      end
      if (r_lat[i] < best) best = r_lat[i];
      if (!r_ovf[i] && r_lat[i] > worst_no) worst_no = r_lat[i];
      sum += r_lat[i];
      k = bin_of(r_open[i]);
      bin_n[k]++;
      if (r_lat[i] > bin_w[k]) bin_w[k] = r_lat[i];
      core_n[r_core[i]]++;
      if (r_lat[i] > core_w[r_core[i]]) core_w[r_core[i]] = r_lat[i];
    end
    for (int k = 0; k < NBIN; k++)
      $display(
        "%s: open INST message %s bytes: %0d quiesces, worst %0d",
        name,
        bin_txt[k],
        bin_n[k],
        bin_w[k]
      );
    for (int c = 0; c < env.num_cores; c++)
      $display("%s: core %0d: %0d quiesces, worst %0d", name, c, core_n[c], core_w[c]);
    s = $sformatf("worst of %0d quiesces in %0d captures, core %0d, open INST message %0d bytes",
                  r_lat.size(), b, r_core[wi], r_open[wi]);
    s = {s, $sformatf(", loads %s; best %0d, mean %0.1f", r_load[wi], best,
                      real'(sum) / real'(r_lat.size()))};
    s = {s, $sformatf("; worst without an OVERFLOW in the flush %0d", worst_no)};
    rst_max   = 0;
    words_max = 0;
    foreach (r_rst[i]) begin
      if (r_rst[i] > rst_max) rst_max = r_rst[i];
      if (r_words[i] > words_max) words_max = r_words[i];
    end
    if (backlog) begin
      s = {s, $sformatf("; the worst had %0d restarts and %0d words after edge 1", r_rst[wi],
                        r_words[wi])};
      s = {s, $sformatf("; up to %0d restarts and %0d words after edge 1", rst_max, words_max)};
      s = {s, $sformatf("; bound %0d; target %0d", bound, target)};
      $display("FIGURE quiesce_latency_backlog %0d trace cycles (%s, %s)", worst, cfg_name, s);
    end else begin
      s = {s, $sformatf("; target %0d", target)};
      $display("FIGURE quiesce_latency %0d trace cycles (%s, %s)", worst, cfg_name, s);
    end
    if (backlog && arg_int("COVER", 1) != 0) begin
      if (rst_max < arg_int("COVER_RST", 5))
        env.fail(
          $sformatf(
          "no quiesce with %0d restarts after edge 1 (most %0d)", arg_int("COVER_RST", 5), rst_max
          ));
      for (int c = 0; c < env.num_cores; c++)
      if (core_n[c] == 0) env.fail($sformatf("core %0d was never quiesced", c));
    end else if (arg_int("COVER", 1) != 0) begin
      if (bin_n[0] == 0) env.fail("no quiesce with nothing open in the encoder");
      n_long = 0;
      foreach (r_open[i]) if (r_open[i] >= cover_long) n_long++;
      if (n_long == 0)
        env.fail($sformatf(
                 "no quiesce that flushed an INST message of %0d or more payload bytes", cover_long
                 ));
      for (int c = 0; c < env.num_cores; c++)
      if (core_n[c] == 0) env.fail($sformatf("core %0d was never quiesced", c));
    end
    if (target != 0 && worst > target)
      env.fail($sformatf("quiesce latency %0d trace cycles, target %0d", worst, target));
  endtask
endclass

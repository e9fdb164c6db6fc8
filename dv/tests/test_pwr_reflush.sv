// test_pwr_reflush: a subsystem quiesce during which a tap writes while its funnel input is
// being flushed again (doc/pwr.rst, Subsystem quiesce: the start flushes every input, and the
// inputs of the taps are flushed again while the funnel is not empty; doc/funnel.rst: a
// partial word keeps the funnel non-empty until a flush pads it out; doc/bte.rst). The
// requirement: "The whole subsystem enters idle with no clock toggling except the TAP"; with
// PWR_TIMEOUT 0 (no time-out) the request must end in an accept once every source is idle.
// Per round (+ROUNDS, default 3): both sinks capture (the on-chip sink from word 0, the memory
// sink into a 1 MiB ring); the memory sink's slave raises AWREADY and WREADY in a random 2 to
// 5 % of its cycles and answers 1 to 8 cycles after the last beat, so the funnel output waits
// for it; every core retires a random program at full rate for 500 to 3,000 system cycles,
// then nothing; tap +TAP (default 0) in BMODE_BT (+BMODE=mt: BMODE_MT; alt: alternating per
// round) without data capture, BTE_IDLE_CLOSE +ICLOSE (default 64); the other taps and the
// system source off. Then the SoC lowers sys_qreq_ni and the tap carries single legal
// transactions (one read or one write burst of up to 16 beats, responses 1 to 4 cycles later,
// READY lines held high between them), the first at once, then one every 20 to 60 system
// cycles (20 to 300 while the memory-sink FIFO holds words), until FUN_FLUSH has shown the
// start's flushes complete and 0 to +EXTRA (default 1,000) cycles more have passed. The bus
// then pauses until FUN_FLUSH shows the tap's input alone in flush with the memory-sink FIFO
// nearly full (at most 8,000 cycles; after a flush of the tap with other inputs, 6 to 20
// transactions 20 to 60 cycles apart fill the FIFOs again); 4 to 20 cycles into that flush
// the tap carries one more transaction, and the bus is idle for good (no VALID, READY lines
// held). +WAIT_MIN (default 0) to 2,000 cycles later the slave takes every beat at once.
// The traffic and the FUN_FLUSH reads run only while at least backlog_min funnel words (the
// burst buffer's and output queue's 68 beats, doc/sink_mem.rst, Buffer and AXI master, and a
// margin: 71 words in main, 142 in the smallest configuration) are between the funnel output
// and the slave (the words the bench saw leave the funnel minus the beats the slave took), so
// the memory-sink FIFO holds words and the stop decision cannot come while a transaction runs.
// Checked: the accept (sys_qaccept_no low); the run fails at HANG_PS (50 us) after the slave
// took every beat, as a hang (FUN_STATUS and PWR_STATUS printed), and on a deny. Then the
// exit, both sinks stopped with SYNC, and the capture: the on-chip sink and the ring hold the
// same bytes up to the shorter (the bursts checked as the memory-sink tests do), the stream
// decodes, every core's trace passes the environment's check (OVERFLOW allowed: the cores
// outrun the slave; the end is not checked, as a trace that ends in an overflow has no
// SYNC_END), and the tap's bus trace passes the bus scoreboard (OVERFLOW allowed: the tap's
// words wait behind the cores' flushes while its FIFO fills).
class test_pwr_reflush #(
  int RW = 2
) extends test_pwr_sysq #(RW);
  localparam int unsigned REFLUSH_WAIT = 8000;  // cycles the bus pauses for the flush again
  localparam int unsigned TRAFFIC_MAX = 20000;  // cycles of traffic at most

  int unsigned wb;
  int          backlog_min;  // words: the memory sink's buffer and output queue, a margin
  int          backlog_full;  // words: the memory-sink FIFO full but for a margin
  bit          verbose;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    // The system source stays off (no run-control check).
    env.rc_check = 0;
  endfunction

  // Funnel words between the funnel output and the memory sink's slave.
  function int backlog();
    return int'(env.fun_word_t.size()) - int'(env.mem.n_wbeats * 8 / wb);
  endfunction

  // FUN_FLUSH: the tap's input in flush (f), any core's input in flush (cores), only the tap's
  // input in flush (alone).
  task read_flushing(output bit f, output bit cores, output bit alone);
    logic [31:0] d;
    env.rd(env.A_FUN_FLUSH, d);
    d &= (32'(1) << env.nsrc) - 1;
    f = d[env.num_cores+tap];
    cores = (d & ((32'(1) << env.num_cores) - 1)) != 0;
    alone = d == (32'(1) << (env.num_cores + tap));
  endtask

  // Waits for the answer to the subsystem request; fails as a hang limit ps after t0.
  task wait_answer(longint t0, longint limit, string what);
    while (q[SYS].vif.qaccept_n === 1'b1 && q[SYS].vif.qdeny !== 1'b1) begin
      @(posedge env.ctl.trace_clk);
      if ($time - t0 > limit) begin
        report_hang(tap);
        env.fail($sformatf(
                 "%s: subsystem quiesce not accepted %0d ns after %s (sys_qaccept_no still 1)",
                 name,
                 limit / 1000,
                 what
                 ));
      end
    end
  endtask

  // The request's result: an accept, no deny (every source idle, PWR_TIMEOUT 0).
  task check_accept(qres_e res, string ctx);
    if (res == qch_ctrl_model::QRES_DENY) begin
      report_hang(tap);
      env.fail({ctx, ": subsystem quiesce denied with PWR_TIMEOUT 0"});
    end
    if (res != qch_ctrl_model::QRES_ACCEPT)
      env.fail($sformatf("%s: subsystem quiesce %s", ctx, res.name()));
  endtask

  // Both sinks stopped with SYNC and read, equal up to the shorter, which is decoded and
  // checked: the cores of cmask, the tap's bus trace.
  task check_round(string ctx, bit [3:0] cmask, bit end_at_end, bit bus_ovf);
    byte unsigned onchip[$];
    byte unsigned ring[$];
    ms.read_both_sinks(onchip, ring, ctx, ": the round's trace is too long");
    if (ring.size() == 0 || onchip.size() == 0)
      env.fail($sformatf(
               "%s: on-chip sink %0d bytes, ring %0d bytes", ctx, onchip.size(), ring.size()));
    $display("%s: %s: on-chip sink %0d bytes, ring %0d bytes, equal up to the shorter", name, ctx,
             onchip.size(), ring.size());
    if (onchip.size() <= ring.size()) env.sdec.take_bytes(onchip, 0);
    else env.sdec.take_bytes(ring, 0);
    env.check_capture(cmask, 0, end_at_end, 0, 1);
    bus.check_bus(4'(1) << tap, bus_ovf);
  endtask

  // Single transactions on the tap: one read or one write burst at a time, responses 1 to 4
  // cycles after the request, the READY lines high from the first one on.
  function void single_profile();
    axi_tap_agent a;
    bus.profile(tap, "mixed");
    a = env.agt[tap];
    a.max_rd = 1;
    a.max_wr = 1;
    a.resp_dly_min = 1;
    a.resp_dly_max = 4;
    a.b_stall_pct = 0;
    a.r_stall_pct = 0;
    a.awready_stall_pct = 0;
    a.wready_stall_pct = 0;
    a.arready_stall_pct = 0;
    a.bready_stall_pct = 0;
    a.rready_stall_pct = 0;
    a.idle_pct = 0;
  endfunction

  // The tap's traffic from the fall of QREQn (see the header); returns with the bus idle.
  task traffic(int r, int unsigned extra, output int unsigned n_txn, output bit late);
    int unsigned n_joint;
    longint t0;
    longint t_ready;
    bit stop;
    bit seen;
    bit cores_done;
    bit tap_clear;
    bit ready;
    t0 = env.ctl.sys_cycles;
    if (verbose)
      $display(
        "%0t: round %0d: backlog %0d words at the request (min %0d)",
        $time,
        r,
        backlog(),
        backlog_min
      );
    n_txn = 0;
    late = 0;
    stop = 0;
    seen = 0;
    cores_done = 0;
    tap_clear = 0;
    ready = 0;
    t_ready = 0;
    n_joint = 0;
    // The first transaction at once: the tap is busy before any flush of the start completes.
    env.agt[tap].run(1);
    n_txn++;
    while (!stop) begin
      longint gap_end;
      bit full;
      // A gap of up to 60 cycles keeps the tap busy (its message closes BTE_IDLE_CLOSE, 64,
      // cycles after its last record); a longer one only while the memory-sink FIFO holds
      // words. Either way no stop can be decided before the next transaction.
      full = backlog() >= backlog_min;
      gap_end = env.ctl.sys_cycles + $urandom_range(20, full ? 300 : 60);
      while (env.ctl.sys_cycles < gap_end) begin
        bit f;
        bit cf;
        bit fa;
        if (env.ctl.sys_cycles - t0 >= TRAFFIC_MAX ||
            env.fun_word_t.size() * wb > env.sink_bytes / 2 ||
            (ready && env.ctl.sys_cycles - t_ready >= extra && backlog() >= backlog_full)) begin
          stop = 1;
          break;
        end
        if (full && backlog() < backlog_min) break;
        read_flushing(f, cf, fa);
        // the start's flushes: seen in progress, then the cores' complete, then the tap's
        if (f || cf) seen = 1;
        if (seen && !cf) cores_done = 1;
        if (cores_done && !f) tap_clear = 1;
        if (!ready && tap_clear && backlog() >= backlog_min) begin
          ready = 1;
          t_ready = env.ctl.sys_cycles;
        end
      end
      if (stop) break;
      env.agt[tap].run(1);
      n_txn++;
    end
    if (verbose)
      $display(
        "%0t: round %0d: %0d transactions in %0d cycles; start's flushes %s; backlog %0d",
        $time,
        r,
        n_txn,
        env.ctl.sys_cycles - t0,
        tap_clear ? "complete" : "not seen complete",
        backlog()
      );
    if (!ready) return;
    // The pause until the tap's input alone is flushed again while the memory-sink FIFO is
    // full (the funnel output waits for the slave, so the flush stays pending while the
    // words ahead of its marker leave), then one transaction inside that flush. After any
    // other flush of the tap (the first flush again takes every tap and the system source,
    // whose markers pad), 6 to 10 transactions 20 to 60 cycles apart (more while the
    // memory-sink FIFO is not full, 20 at most) fill the tap's FIFO and the memory-sink FIFO
    // again, and the bus pauses again.
    t_ready = env.ctl.sys_cycles;
    while (env.ctl.sys_cycles - t_ready < REFLUSH_WAIT && backlog() >= backlog_min) begin
      bit f;
      bit cf;
      bit fa;
      read_flushing(f, cf, fa);
      if (fa && backlog() >= backlog_full) begin
        env.wait_sys($urandom_range(4, 20));
        if (backlog() >= backlog_min) begin
          env.agt[tap].run(1);
          n_txn++;
          late = 1;
        end
        break;
      end
      if (f) begin
        int unsigned n_fill;
        while (f && backlog() >= backlog_min) read_flushing(f, cf, fa);
        n_fill = $urandom_range(6, 10);
        for (
          int k = 0;
          k < 20 && backlog() >= backlog_min && (k < n_fill || backlog() < backlog_full);
          k++
        ) begin
          if (k > 0) env.wait_sys($urandom_range(20, 60));
          env.agt[tap].run(1);
          n_txn++;
        end
        n_joint++;
      end
    end
    if (verbose)
      $display(
        "%0t: round %0d: %s after a pause of %0d cycles (%0d joint flushes)",
        $time,
        r,
        late ? "a transaction inside a flush of the tap" : "no transaction in a flush",
        env.ctl.sys_cycles - t_ready,
        n_joint
      );
  endtask

  virtual task run();
    int unsigned rounds;
    int unsigned z[5];
    int unsigned n_late;
    int unsigned extra_max;
    bit [3:0] cmask;
    string bmode;
    tap_test_start(3, rounds, bmode);
    for (int i = 0; i < 5; i++) z[i] = 0;
    extra_max = arg_int("EXTRA", 1000);
    verbose = $test$plusargs("VERBOSE");
    wb = env.funnel_w / 8;
    // 64 beats of burst buffer, 4 of output queue and, at FUNNEL_W 32, a held low half
    // (doc/sink_mem.rst, Buffer and AXI master), then the beats a transaction or a register
    // read lasts at the slave's rate (2) and one word
    backlog_min = (64 + 4 + 2) * 8 / wb + ((wb == 4) ? 1 : 0) + 1;
    // the same with the 16 words of the memory-sink FIFO, less the words of two beats
    backlog_full = (64 + 4 - 2) * 8 / wb + ((wb == 4) ? 1 : 0) + 16;
    ms.size = 1 << 20;
    cmask = all_cores();
    n_late = 0;
    wait_all_run();
    env.wr(A_PWR_TIMEOUT, 0);
    env.fun_rec = 1;
    for (int r = 0; r < rounds; r++) begin
      int unsigned modes[4];
      int unsigned pct;
      int unsigned ncyc;
      int unsigned n_txn;
      bit late;
      qres_e res;
      qres_e r2;
      longint t_full;
      longint t_idle;
      string ctx;
      ctx = $sformatf("round %0d", r);
      for (int j = 0; j < 4; j++) modes[j] = 0;
      modes[tap] = (bmode == "mt" || (bmode == "alt" && r % 2 == 1)) ? idl_pkg::BMODE_MT :
          idl_pkg::BMODE_BT;
      pct = $urandom_range(2, 5);
      env.mem.b_lat_min = 1;
      env.mem.b_lat_max = 8;
      env.mem.aw_ready_pct = pct;
      env.mem.w_ready_pct = pct;
      single_profile();
      env.wr(env.bte_addr(tap, bus.O_BTE_IDLE_CLOSE), arg_int("ICLOSE", 64));
      env.clear_expect();
      env.fun_word_t.delete();
      ms.start_msink(0, 1);
      env.enable_cores(cmask);
      bus.bus_enable(4'(1) << tap, modes, 0);
      env.wait_sys(16);
      ncyc = $urandom_range(500, 3000);
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].gen_random(ncyc * RW * 9 / 8, env.seed * 7919 + r * 4 + c + 1);
        env.rt[c].bubble_pct = 0;
        env.rt[c].fill_pct   = 100;
      end
      env.run_cores(cmask);
      fork
        request_sys(res);
        begin
          wait (q[SYS].vif.qreq_n === 1'b0);
          traffic(r, $urandom_range(0, extra_max), n_txn, late);
          t_idle = $time;
          env.wait_sys($urandom_range(arg_int("WAIT_MIN", 0), 2000));
          env.mem.aw_ready_pct = 100;
          env.mem.w_ready_pct  = 100;
          t_full = $time;
          wait_answer(t_full, HANG_PS, "the memory-sink slave took every beat");
        end
      join
      check_accept(res, ctx);
      if (late) n_late++;
      $display(
        "%s: %s (%s, slave %0d %%, cores %0d cycles): %0d transactions%s; accepted %0d ns after the bus fell idle",
        name, ctx, (modes[tap] == idl_pkg::BMODE_MT) ? "MT" : "BT", pct, ncyc, n_txn,
        late ? ", the last inside a flush of the tap" : "",
        (longint'(acc_t[SYS][$]) - t_idle) / 1000);
      q[SYS].wait_cycles($urandom_range(20, 200));
      q[SYS].exit(r2);
      check_round(ctx, cmask, 0, 1);
      bus.bus_disable(4'(1) << tap);
      env.disable_cores(cmask);
    end
    check_counters(z, z);
    $display("%s: %0d of %0d rounds with a transaction inside a flush of the tap", name, n_late,
             rounds);
    $display("%s", q[SYS].summary());
  endtask
endclass

// test_pwr_srcoff: a subsystem quiesce with a funnel input disabled while its FIFO holds
// words (doc/registers.rst, FUN_SRC_EN: "A disabled input is not granted; its FIFO fills and
// its encoder overflows"; the register may be written while tracing). With every source idle
// the requirement "The whole subsystem enters idle with no clock toggling except the TAP"
// asks for the accept: the stop decision does not wait for words that no grant takes while
// their input is off (they stay in its FIFO over the stop), and a deny (PWR_TIMEOUT 0: no
// time-out) would not meet it either.
// Per round (+ROUNDS, default 3): both sinks capture (the on-chip sink from word 0, the memory
// sink from an empty ring, its slave as msink_test sets it from the plusargs); the cores'
// encoders and the system source are off; tap +TAP (default 0) in BMODE_BT or BMODE_FT
// (alternating from +BMODE, default bt) without data capture carries legal mixed traffic (a
// new transaction requested with probability +PCT % (default 30) for a read and the same for
// a write in every system cycle, the agent starting at most one a cycle) for 50 to 300 system
// cycles, then completes what it has in flight; once the encoder reads quiet (BTE_STATUS[1]:
// its pipeline clock gated, nothing held) and 0 to 100 cycles more, FUN_SRC_EN is written with
// the tap's input cleared; 10 to 50 cycles later the tap carries one single transaction of
// one or two beats, whose records stay in the input's FIFO, and the bus is idle for good (no
// VALID, READY lines held); 200 system cycles later the SoC lowers sys_qreq_ni. The traffic
// after the write is that one transaction, and BTE_OVF_COUNT must not change over it: at 30 %
// a longer stretch fills the tap's FIFO (128 bytes in either configuration), and a full FIFO
// keeps the tap's packetizer holding a message, so the tap is not idle (doc/bte.rst, Clock
// gating: nothing held, no open overflow), which no stop may ignore.
// Checked: the accept (sys_qaccept_no low); the run fails at HANG_PS (50 us) after the
// request, as a hang (FUN_STATUS and PWR_STATUS printed), and on a deny. Then the exit, the
// input enabled again (FUN_SRC_EN), and after 400 cycles both sinks stopped with SYNC: the
// on-chip sink and the ring hold the same bytes up to the shorter, the stream decodes, and
// the tap's bus trace passes the bus scoreboard with no OVERFLOW (every cycle, item and
// transaction of the agent, the records written before and after the disable included: the
// words held over the stop came out).
class test_pwr_srcoff #(
  int RW = 2
) extends test_pwr_reflush #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // n system cycles of traffic on the tap: in each, a read and a write requested with pct %
  // each.
  task traffic_for(int unsigned n, int unsigned pct);
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned k;
      k = 0;
      if ($urandom_range(1, 100) <= pct) k++;
      if ($urandom_range(1, 100) <= pct) k++;
      if (k != 0) env.agt[tap].start(k);
      env.wait_sys(1);
    end
  endtask

  // Waits until tap's encoder pipeline is gated (BTE_STATUS[1]): nothing held.
  task wait_gated(string ctx);
    logic [31:0] st;
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(env.bte_addr(tap, bus.O_BTE_STATUS), st);
      polls++;
      if (polls > 2000)
        env.fail($sformatf("%s: BTE_STATUS %08h: the encoder never quiet", ctx, st));
    end while (!st[1]);
  endtask

  virtual task run();
    int unsigned rounds;
    int unsigned z[5];
    int unsigned pct;
    longint worst;
    logic [31:0] all_en;
    string bmode;
    tap_test_start(3, rounds, bmode);
    for (int i = 0; i < 5; i++) z[i] = 0;
    pct = arg_int("PCT", 30);
    all_en = (32'(1) << env.nsrc) - 1;
    worst  = 0;
    wait_all_run();
    env.wr(A_PWR_TIMEOUT, 0);
    for (int r = 0; r < rounds; r++) begin
      int unsigned modes[4];
      int unsigned lead;
      qres_e res;
      qres_e r2;
      longint t_req;
      logic [31:0] ovf0;
      logic [31:0] ovf1;
      longint d_acc;
      string ctx;
      ctx = $sformatf("round %0d", r);
      for (int j = 0; j < 4; j++) modes[j] = 0;
      modes[tap] = ((bmode == "ft") != (r % 2 == 1)) ? idl_pkg::BMODE_FT : idl_pkg::BMODE_BT;
      bus.profile(tap, "mixed");
      env.agt[tap].idle_pct = 0;
      env.clear_expect();
      ms.start_msink(0, 1);
      bus.bus_enable(4'(1) << tap, modes, 0);
      env.wait_sys(16);
      lead = $urandom_range(50, 300);
      traffic_for(lead, pct);
      env.agt[tap].drain();
      env.agt[tap].idle();
      // The input disabled 0 to 100 cycles after the encoder is quiet (BTE_STATUS[1], its
      // pipeline clock gated: nothing held), then one more transaction of 1 or 2 beats, whose
      // words stay in the FIFO, and the bus idle for good.
      wait_gated(ctx);
      env.wait_sys($urandom_range(0, 100));
      env.wr(env.A_FUN_SRC_EN, all_en & ~(32'(1) << (env.num_cores + tap)));
      env.rd(env.bte_addr(tap, bus.O_BTE_OVF_COUNT), ovf0);
      env.wait_sys($urandom_range(10, 50));
      single_profile();
      env.agt[tap].len_max = 1;
      env.agt[tap].run(1);
      env.agt[tap].idle();
      // Every source must be idle: no OVERFLOW after the disable (a full FIFO would hold the
      // tap busy).
      env.rd(env.bte_addr(tap, bus.O_BTE_OVF_COUNT), ovf1);
      if (ovf1 != ovf0)
        env.fail($sformatf("%s: BTE_OVF_COUNT %0d -> %0d after the disable", ctx, ovf0, ovf1));
      env.wait_sys(200);
      fork
        request_sys(res);
        begin
          wait (q[SYS].vif.qreq_n === 1'b0);
          t_req = $time;
          wait_answer(t_req, HANG_PS, $sformatf(
                      "the request (%s, input %0d of tap %0d disabled, every source idle)",
                      ctx,
                      env.num_cores + tap,
                      tap
                      ));
        end
      join
      check_accept(res, ctx);
      d_acc = longint'(acc_t[SYS][$]) - t_req;
      if (d_acc > worst) worst = d_acc;
      $display(
        "%s: %s (%s): %0d cycles of traffic before the disable; accepted %0d ns after the request",
        name, ctx, (modes[tap] == idl_pkg::BMODE_FT) ? "FT" : "BT", lead, d_acc / 1000);
      q[SYS].wait_cycles($urandom_range(20, 200));
      q[SYS].exit(r2);
      env.wr(env.A_FUN_SRC_EN, all_en);
      env.wait_sys(400);
      check_round(ctx, 4'b0000, 1, 1);
      bus.bus_disable(4'(1) << tap);
    end
    check_counters(z, z);
    $display("FIGURE srcoff_accept_after_request_ns %0d (worst of %0d rounds)", worst / 1000,
             rounds);
    $display("%s", q[SYS].summary());
  endtask
endclass

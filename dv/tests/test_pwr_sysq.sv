// test_pwr_sysq: a subsystem quiesce requested while a bus source writes, in a bus mode in
// which an idle bus writes nothing (doc/pwr.rst, Subsystem quiesce: the start flushes every
// input once, the stop decision waits for every source idle and funnel_empty; doc/funnel.rst:
// a partial word keeps the funnel non-empty until a flush pads it out; doc/bte.rst). Both
// sinks capture (the memory sink from an empty ring, the on-chip sink from word 0); the cores
// are not enabled; the system source runs without periodic SYNC (and writes nothing, since no
// core changes its run state); PWR_TIMEOUT = +TIMEOUT (default 0: no time-out).
// Per round (+ROUNDS, default 4): tap +TAP (default 0) in BMODE_BT or BMODE_MT (alternating
// from +BMODE, default bt), legal mixed AXI traffic on its port (every idle gap shorter than
// BTE_IDLE_CLOSE, so the tap is never idle while the traffic runs); after 50 to 300 cycles
// of it the SoC lowers sys_qreq_ni; the traffic goes on for 100 to 400 system cycles, then
// completes what it has in flight and the port stays idle for good (no VALID, READY lines
// held). Checked:
// - no answer while the tap carries traffic; no deny (the time-out, when set, is long enough
//   for the traffic and the bound below);
// - the accept (sys_qaccept_no low) within the bound below of the bus falling idle (FIGURE
//   sysq_accept_after_idle_ns); the run fails at HANG_PS (50 us) after the bus fell idle,
//   before the watchdog, as a hang (FUN_STATUS and PWR_STATUS printed);
// - then the exit, both sinks stopped with SYNC, and the capture: the on-chip sink and the
//   memory ring hold the same bytes (the bursts checked as the memory-sink tests do), the
//   stream decodes, and the tap's bus trace passes the bus scoreboard (every cycle, item and
//   transaction of the agent, no OVERFLOW), the system source's packets the run-control check.
// The bound, counted from the pages (system cycles S, trace cycles t, about 2.5 ns each): the
// last handshake reaches the message builder 10 S after it (doc/bte.rst, Latency); the open
// message closes BTE_IDLE_CLOSE S later (64 at reset); the packetizer, the dual-clock FIFO and
// the funnel take it out in at most 32 t (a 40-byte packet: 2 + 5 words, FIFO 3 t, funnel 8 t,
// doc/pktz.rst, doc/funnel.rst); one more flush with SYNC of the input (doc/funnel.rst, Flush
// protocol) at most 64 t; the memory sink's last full burst issued and answered within 32 S
// plus the slave's latency (+MS_LAT_MAX, default 40); the stop decision, the system stop and
// the accept 10 t (doc/pwr.rst, Subsystem quiesce). The bound is twice that sum.
class test_pwr_sysq #(
  int RW = 2
) extends test_pwr_base #(RW);
  localparam longint HANG_PS = 50_000_000;  // 50 us: the hang limit after the bus fell idle
  localparam longint CYC_PS = 2500;  // a system or trace cycle at the stated clocks
  localparam int unsigned N_BUS_STEPS = 10;  // doc/bte.rst, Latency: handshake to the builder

  test_bus_base #(RW) bus;  // bus encoder programming and the bus scoreboard's checks
  msink_test #(RW)    ms;   // memory-sink start, bursts and ring readout
  int unsigned        tap;  // the tap traced (+TAP)

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    bus = new(env, name);
    ms  = new(env, name);
  endfunction

  // Diagnosis of a quiesce that does not complete.
  task report_hang(int tap);
    logic [31:0] fs;
    logic [31:0] ps;
    logic [31:0] bs;
    logic [31:0] ff;
    env.rd(env.A_FUN_STATUS, fs);
    env.rd(env.A_FUN_FLUSH, ff);
    env.rd(A_PWR_STATUS, ps);
    env.rd(env.bte_addr(tap, bus.O_BTE_STATUS), bs);
    $display("%s: FUN_STATUS %08h (empty %0d) FUN_FLUSH %08h PWR_STATUS %08h BTE_STATUS %08h",
             name, fs, fs[0], ff, ps, bs);
  endtask

  // Start of the tap tests of this class and of those built on it: the bench set up, +ROUNDS
  // (def_rounds when absent), +TAP (checked against the configuration) and +BMODE (bt) read,
  // the memory-sink agent and the bus checks configured.
  protected task tap_test_start(int unsigned def_rounds, output int unsigned rounds,
                                output string bmode);
    setup();
    rounds = arg_int("ROUNDS", def_rounds);
    tap = arg_int("TAP", 0);
    bmode = arg_str("BMODE", "bt");
    if (tap >= env.num_taps)
      env.fail($sformatf("+TAP=%0d: the configuration has %0d taps", tap, env.num_taps));
    ms.setup_agent();
    bus.read_cfg();
  endtask

  virtual task run();
    int unsigned rounds;
    int unsigned tmo;
    int unsigned idle_close;
    int unsigned ms_lat_max;
    int unsigned bound_cyc;
    longint bound;
    longint worst;
    string bmode;
    int unsigned z[5];
    tap_test_start(4, rounds, bmode);
    for (int i = 0; i < 5; i++) z[i] = 0;
    tmo = arg_int("TIMEOUT", 0);
    ms_lat_max = env.mem.b_lat_max;
    idle_close = 64;  // BTE_IDLE_CLOSE at reset (doc/bte.rst, Registers)
    bound_cyc = 2 * (N_BUS_STEPS + idle_close + 32 + 64 + 32 + ms_lat_max + 10);
    bound = bound_cyc * CYC_PS;
    worst = 0;
    wait_all_run();
    env.wr(A_PWR_TIMEOUT, tmo);
    $display(
      "%s: tap %0d, PWR_TIMEOUT %0d, accept bound %0d ns after the bus falls idle (%0d cycles)",
      name, tap, tmo, bound / 1000, bound_cyc);
    for (int r = 0; r < rounds; r++) begin
      int unsigned modes[4];
      int unsigned lead;
      int unsigned after;
      bit [3:0] tmask;
      qres_e res;
      qres_e r2;
      longint t_idle;
      longint d_acc;
      byte unsigned onchip[$];
      byte unsigned ring[$];
      tmask = 4'(1) << tap;
      for (int j = 0; j < 4; j++) modes[j] = 0;
      modes[tap] = ((bmode == "mt") != (r % 2 == 1)) ? idl_pkg::BMODE_MT : idl_pkg::BMODE_BT;
      bus.profile(tap, "mixed");
      // Idle gaps (and response waits) shorter than BTE_IDLE_CLOSE: the tap is not idle
      // while the traffic runs, so the stop can only come once the bus is idle for good.
      env.agt[tap].idle_max = 40;
      env.clear_expect();
      ms.start_msink(0, 1);
      bus.bus_enable(tmask, modes, 0);
      env.wait_sys(16);
      lead = $urandom_range(50, 300);
      after = $urandom_range(100, 400);
      env.agt[tap].start(1000000);
      env.wait_sys(lead);
      fork
        request_sys(res);
        begin
          wait (q[SYS].vif.qreq_n === 1'b0);
          env.wait_sys(after);
          if (q[SYS].vif.qaccept_n !== 1'b1 || q[SYS].vif.qdeny !== 1'b0)
            env.fail($sformatf(
                     "round %0d: the subsystem answered while tap %0d carried traffic", r, tap));
          env.agt[tap].drain();
          env.agt[tap].idle();
          t_idle = $time;
          while (q[SYS].vif.qaccept_n === 1'b1 && q[SYS].vif.qdeny !== 1'b1) begin
            @(posedge env.ctl.trace_clk);
            if ($time - t_idle > HANG_PS) begin
              report_hang(tap);
              env.fail($sformatf(
                       {
                         "round %0d (%s): subsystem quiesce not accepted %0d ns after the bus of ",
                         "tap %0d fell idle (sys_qaccept_no still 1, every source idle)"
                       },
                       r,
                       (modes[tap] == idl_pkg::BMODE_MT) ? "MT" : "BT",
                       HANG_PS / 1000,
                       tap
                       ));
            end
          end
        end
      join
      if (res == qch_ctrl_model::QRES_DENY) begin
        report_hang(tap);
        env.fail($sformatf(
                 {
                   "round %0d: subsystem quiesce denied %0d ns after the bus fell idle ",
                   "(PWR_TIMEOUT %0d) although every source was idle"
                 },
                 r,
                 (longint'(deny_t[SYS][$]) - t_idle) / 1000,
                 tmo
                 ));
      end
      if (res != qch_ctrl_model::QRES_ACCEPT)
        env.fail($sformatf("round %0d: subsystem quiesce %s", r, res.name()));
      d_acc = longint'(acc_t[SYS][$]) - t_idle;
      if (d_acc < 0)
        env.fail(
          $sformatf(
          "round %0d: accepted at %0t, before the bus fell idle at %0t", r, acc_t[SYS][$], t_idle));
      $display(
        "%s",
        $sformatf(
          {"%s: round %0d (%s): %0d cycles of traffic after QREQn fell; accepted %0d ns after ",
           "the bus fell idle"}, name, r, (modes[tap] == idl_pkg::BMODE_MT) ? "MT" : "BT", after,
            d_acc / 1000));
      if (d_acc > worst) worst = d_acc;
      if (d_acc > bound)
        env.fail($sformatf(
                 "round %0d: accepted %0d ns after the bus fell idle, bound %0d ns",
                 r,
                 d_acc / 1000,
                 bound / 1000
                 ));
      q[SYS].wait_cycles($urandom_range(20, 200));
      q[SYS].exit(r2);
      // The capture: both sinks stopped with SYNC, the same bytes in both, the full check.
      ms.read_both_sinks(onchip, ring, $sformatf("round %0d", r),
                         ": the round's traffic is too long");
      if (ring.size() == 0 || onchip.size() == 0)
        env.fail($sformatf(
                 "round %0d: on-chip sink %0d bytes, ring %0d bytes", r, onchip.size(), ring.size()
                 ));
      $display("%s: round %0d: on-chip sink %0d bytes, ring %0d bytes, equal up to the shorter",
               name, r, onchip.size(), ring.size());
      // The shorter of the two must hold the whole trace.
      if (onchip.size() <= ring.size()) env.sdec.take_bytes(onchip, 0);
      else env.sdec.take_bytes(ring, 0);
      env.check_capture(4'b0000, 0, 1, 0, 0);
      bus.check_bus(tmask, 0);
      bus.bus_disable(tmask);
    end
    check_counters(z, z);
    $display("FIGURE sysq_accept_after_idle_ns %0d (worst of %0d rounds, bound %0d)", worst / 1000,
             rounds, bound / 1000);
    $display("%s", q[SYS].summary());
  endtask
endclass

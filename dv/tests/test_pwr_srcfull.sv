// test_pwr_srcfull: a subsystem quiesce with a source behind a disabled funnel input that has
// filled its FIFO (doc/pwr.rst, Subsystem quiesce, Usable inputs, Stop decision; doc/funnel.rst,
// Power-controller status). PWR_TIMEOUT 0, both sinks capture, the system source off. Per round
// (+ROUNDS, default 2), +SRC=tap (default): tap +TAP (default 0) in BMODE_BT or BMODE_FT
// (alternating from +BMODE, default bt), mixed legal traffic (a read and a write each requested
// with probability +PCT % (30) a system cycle, bursts up to 16 beats) for 50 to 300 cycles, the
// input disabled (+DISABLE=src: FUN_SRC_EN without its bit; ctrl: FUN_CTRL 0), the same traffic
// 20 to 200 cycles more, then the bus idle for good; BTE_STATUS[3] (overflow) must be set.
// +SRC=core: core +CORE (default 0) traced, retiring a random program with each slot valid with
// probability about 0.9 a core cycle, its input disabled 100 to 1,000 core cycles in, retirement
// stopped 200 to 2,000 core cycles later; tap +TAP in BMODE_BT on an idle bus. 200 system cycles
// later the SoC lowers sys_qreq_ni. Checked: the accept (a deny fails; a hang fails 50 us after
// the request, with the status registers printed); the exit; the input enabled again; 400 cycles
// later both sinks stopped with SYNC, byte-equal up to the shorter, decoded; the bus scoreboard
// over every cycle and transaction of the tap, and the core's trace against the model (OVERFLOW
// allowed; the end is checked only without one); the encoder's OVERFLOW in the stream whenever
// its status showed an overflow (what the FIFO, packetizer and encoder held came out). A core
// run fails unless in one round at least the encoder offers a message that its packetizer does
// not take just before the request (the FIFO full).
class test_pwr_srcfull #(
  int RW = 2
) extends test_pwr_srcoff #(RW);
  int unsigned core;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // The input of the source disabled (FUN_SRC_EN without bit k, or FUN_CTRL 0), or enabled
  // again.
  task set_input(int unsigned k, bit ctrl, bit on);
    logic [31:0] all_en;
    all_en = (32'(1) << env.nsrc) - 1;
    if (ctrl) env.wr(env.A_FUN_CTRL, 32'(on));
    else env.wr(env.A_FUN_SRC_EN, on ? all_en : all_en & ~(32'(1) << k));
  endtask

  // Core c retires its loaded stream; lead core cycles in, its input is disabled, and after
  // more core cycles the rest of the stream is dropped, so retirement stops there.
  task retire_and_disable(int c, int unsigned lead, int unsigned more, bit ctrl);
    fork
      env.run_cores(4'(1) << c);
      begin
        repeat (lead) @(posedge env.cvif[c].clk);
        set_input(c, ctrl, 0);
        repeat (more) @(posedge env.cvif[c].clk);
        if (env.rt[c].n_driven == 0) env.fail($sformatf("core %0d: nothing retired", c));
        if (env.rt[c].n_driven >= env.rt[c].events.size())
          env.fail($sformatf("core %0d: the stream ended before the stop", c));
        env.rt[c].events = env.rt[c].events[0:env.rt[c].n_driven-1];
      end
    join
  endtask

  virtual task run();
    int unsigned rounds;
    int unsigned z[5];
    int unsigned pct;
    int unsigned n_held;
    bit use_core;
    bit ctrl;
    bit [3:0] tmask;
    bit [3:0] cmask;
    string bmode;
    tap_test_start(2, rounds, bmode);
    for (int i = 0; i < 5; i++) z[i] = 0;
    core = arg_int("CORE", 0);
    pct = arg_int("PCT", 30);
    use_core = arg_str("SRC", "tap") == "core";
    ctrl = arg_str("DISABLE", "src") == "ctrl";
    if (core >= env.num_cores)
      env.fail($sformatf("+CORE=%0d: the configuration has %0d cores", core, env.num_cores));
    tmask = 4'(1) << tap;
    cmask = use_core ? 4'(1) << core : 4'b0000;
    n_held = 0;
    wait_all_run();
    env.wr(A_PWR_TIMEOUT, 0);
    for (int r = 0; r < rounds; r++) begin
      int unsigned modes[4];
      int unsigned lead;
      int unsigned more;
      int unsigned k;
      qres_e res;
      qres_e r2;
      longint t_req;
      logic [31:0] fs;
      logic [31:0] bs;
      logic [31:0] ist;
      bit ovf;
      bit held;
      string ctx;
      string what;
      ctx = $sformatf("round %0d", r);
      for (int j = 0; j < 4; j++) modes[j] = 0;
      modes[tap] = (!use_core && ((bmode == "ft") != (r % 2 == 1))) ? idl_pkg::BMODE_FT :
          idl_pkg::BMODE_BT;
      bus.profile(tap, "mixed");
      env.agt[tap].idle_pct = 0;
      env.clear_expect();
      ms.start_msink(0, 1);
      bus.bus_enable(tmask, modes, 0);
      if (use_core) begin
        env.wr(env.ite_addr(core, env.O_ITE_STATUS), 32'h4);
        env.enable_cores(cmask);
      end
      env.wait_sys(16);
      if (use_core) begin
        k = core;
        lead = $urandom_range(100, 1000);
        more = $urandom_range(200, 2000);
        env.rt[core].gen_random((lead + more) * RW + 64, env.seed * 7919 + r * 4 + core + 1);
        env.rt[core].bubble_pct = (RW > 1) ? 1 : 10;
        env.rt[core].lead_gap_pct = 9;
        env.rt[core].fill_pct = 90;
        retire_and_disable(core, lead, more, ctrl);
        what = $sformatf("core %0d", core);
      end else begin
        k = env.num_cores + tap;
        lead = $urandom_range(50, 300);
        more = $urandom_range(20, 200);
        traffic_for(lead, pct);
        set_input(k, ctrl, 0);
        traffic_for(more, pct);
        env.agt[tap].drain();
        env.agt[tap].idle();
        what = $sformatf("tap %0d (%s)", tap, (modes[tap] == idl_pkg::BMODE_FT) ? "FT" : "BT");
      end
      env.wait_sys(200);
      env.rd(env.A_FUN_STATUS, fs);
      env.rd(env.bte_addr(tap, bus.O_BTE_STATUS), bs);
      ist = 0;
      if (use_core) env.rd(env.ite_addr(core, env.O_ITE_STATUS), ist);
      ovf = use_core ? ist[2] : bs[3];
      // the encoder offers a message that its packetizer does not take: the FIFO is full
      held = use_core && env.tap_pend[core];
      $display("%s",
               $sformatf(
                 {"%s: %s: %s, %0d + %0d cycles, input %0d disabled by %s; before the request ",
                  "FUN_STATUS %08h BTE_STATUS %08h ITE_STATUS %08h, a message held %0d"}, name,
                   ctx, what, lead, more, k, ctrl ? "FUN_CTRL" : "FUN_SRC_EN", fs, bs, ist, held));
      if (!use_core && !ovf)
        env.fail($sformatf(
                 "%s: BTE_STATUS %08h: no overflow of the tap, so its FIFO did not fill", ctx, bs));
      if (held) n_held++;
      fork
        request_sys(res, ~cmask);
        begin
          wait (q[SYS].vif.qreq_n === 1'b0);
          t_req = $time;
          wait_answer(t_req, HANG_PS, $sformatf(
                      "the request (%s, input %0d disabled, every source idle)", ctx, k));
        end
      join
      check_accept(res, ctx);
      $display("%s: %s: accepted %0d ns after the request", name, ctx,
               (longint'(acc_t[SYS][$]) - t_req) / 1000);
      q[SYS].wait_cycles($urandom_range(20, 200));
      q[SYS].exit(r2);
      set_input(k, ctrl, 1);
      env.wait_sys(400);
      check_round(ctx, cmask, !(use_core && ovf), 1);
      if (ovf && use_core && env.idec[core].n_overflow == 0)
        env.fail($sformatf(
                 "%s: ITE_STATUS %08h, but no OVERFLOW of core %0d in the stream", ctx, ist, core));
      if (ovf && !use_core && env.bdec[tap].n_overflow == 0)
        env.fail($sformatf(
                 "%s: BTE_STATUS %08h, but no OVERFLOW of tap %0d in the stream", ctx, bs, tap));
      bus.bus_disable(tmask);
      if (use_core) env.disable_cores(cmask);
    end
    if (use_core && n_held == 0)
      env.fail($sformatf(
               "core %0d: in no round of %0d did the encoder hold a message: its FIFO never filled",
               core,
               rounds
               ));
    check_counters(z, z);
    $display("%s", q[SYS].summary());
  endtask
endclass

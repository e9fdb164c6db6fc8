// test_pwr_timeout: deny on the time-out (doc/pwr.rst, Q-Channel state machine, Time-out)
// with a sink that does not drain. Both sinks capture (the memory sink from an empty ring,
// the on-chip sink from word 0); PWR_TIMEOUT = +TIMEOUT (default drawn from 64..400).
// For each core, then for the subsystem: the memory-sink slave stops answering (AWREADY and
// WREADY low), traffic on the core (core 0 for the subsystem; dense discontinuities, the
// encoder may overflow) fills the memory sink's buffers until the funnel's output stalls, and
// the SoC requests the quiesce (+TCORES, default all, selects the cores). The flush cannot
// complete: the request must be denied by the time-out, PWR_TIMEOUT trace cycles after the
// start, which is 3 to 4 trace edges after QREQn falls (synchronizer, request edge, start):
// the deny edge is taken within PWR_TIMEOUT + 2 to PWR_TIMEOUT + 6 edges of the request, with
// the time-out flag of PWR_STATUS set and the deny counted. The slave then answers again;
// every flush completes; each core retires again and a last quiesce of each core is accepted.
// Both sinks are stopped and the on-chip sink gets the full check (nothing lost behind the
// stall; the denied quiesces' flushes are in the stream).
class test_pwr_timeout #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task stall(bit on);
    env.mem.aw_ready_pct = on ? 0 : 100;
    env.mem.w_ready_pct  = on ? 0 : 100;
  endtask

  task check_deny(int ch, int unsigned tmo);
    int unsigned lat;
    logic [31:0] d;
    lat = trace_edges(req_t[ch][$], deny_t[ch][$]);
    $display("%s: %s denied %0d trace cycles after QREQn fell (PWR_TIMEOUT %0d)", name, st_name(ch
             ), lat, tmo);
    if (lat < tmo + 2 || lat > tmo + 6)
      env.fail($sformatf(
               "%s: deny %0d trace cycles after the request, PWR_TIMEOUT %0d", st_name(ch), lat, tmo
               ));
    env.rd(A_PWR_STATUS, d);
    if (!d[(ch==SYS)?16 : 12+ch])
      env.fail($sformatf("PWR_STATUS %08h: %s time-out flag clear after a time-out", d, st_name(ch)
               ));
  endtask

  virtual task run();
    int unsigned tmo;
    bit [3:0] mask;
    logic [31:0] st;
    int unsigned z[5];
    bit [3:0] tcores;
    setup();
    tcores = 4'(arg_int("TCORES", 15));
    for (int i = 0; i < 5; i++) z[i] = 0;
    tmo = arg_int("TIMEOUT", $urandom_range(64, 400));
    mask = all_cores();
    wait_all_run();
    env.wr(A_PWR_TIMEOUT, tmo);
    env.mem.clear();
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.wr(env.A_FUN_CTRL, 0);
    env.msink_start(40'h80_0000_0000, 32'h0004_0000, 0, 0, 32'hFFFF_FFFF, st);
    if (st[11:9] != 0 || !st[0]) env.fail($sformatf("MSINK_STATUS %08h after the start", st));
    env.start_capture(0);
    env.enable_cores(mask);
    for (int ch = 0; ch <= env.num_cores; ch++) begin
      qres_e res;
      qres_e r2;
      int c;
      c = (ch == int'(env.num_cores)) ? SYS : ch;
      if (c != SYS && !tcores[c]) continue;
      stall(1);
      fill_until_stalled(env.seed * 61 + ch, (c == SYS) ? 4'b0001 : 4'(1) << c);
      if (c == SYS) request_sys(res);
      else begin
        env.note_flush(c, 1);
        q[c].request(res);
      end
      if (res != qch_ctrl_model::QRES_DENY)
        env.fail($sformatf("%s: quiesce with the sink stalled: %s", st_name(c), res.name()));
      q[c].wait_cycles($urandom_range(1, 20));
      q[c].exit(r2);
      check_deny(c, tmo);
      stall(0);
      env.wait_sys(400);
    end
    // Retirement again (after the fillers' jumps any pc follows), then a quiesce of each core
    // with the slave answering: accepted, and its SYNC_END closes the trace.
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(60, env.seed * 89 + c);
      env.rt[c].bubble_pct = 20;
    end
    env.run_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      qres_e res;
      quiesce_core(c, 0, 40, res);
      if (res != qch_ctrl_model::QRES_ACCEPT)
        env.fail($sformatf("core %0d: quiesce after the stall: %s", c, res.name()));
    end
    check_counters(z, z);
    // Both stops (the model is told one flush with SYNC), then the on-chip sink's check.
    env.stop_both_sinks();
    env.check_capture(mask);
    for (int c = 0; c < env.num_cores; c++) $display("%s", q[c].summary());
    $display("%s", q[SYS].summary());
  endtask
endclass

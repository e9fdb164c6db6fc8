// test_ctm_latency: the halt-latency target of the requirements (doc/ctm.rst, Halt latency):
// a comparator hit on one core asserts rc_halt_req_o at every core of its halt group within
// 12 cycles of the slower clock. Every core is in halt group 0 and resume group 0 and
// retires random streams in the background. Per trial, source core A (each core in turn),
// comparator k on a pc that only an injected slot of A carries, channel ch with
// CTM_IN_CH[ch] = comparator k and CTM_OUT_CH[ch] = halt core A, its gate open; the path is
// free (the block settled, no hit of k before). Latency to core B = time of the edge at which
// rc_halt_req_o[B] rises minus the time of the edge that starts A's cycle with the slot at
// the pins, in periods of the slower of the core and system clocks (both measured). Checks
// per trial and core: within the target of 12, and within the path's bounds of the
// specification, 3 T_A + 3 T_s + 2 T_B to 3 T_A + 4 T_s + 3 T_B; every core halted; then a
// resume of A resumes all. Prints FIGURE halt_latency_<RATIO> <worst> cycles of the slower
// clock. The clocks come from tb_dts's +CORE_HALF_PS and +SYS_HALF_PS.
//   +TRIALS=<n> trials per core (default 4), +RATIO=<name> (default 450_400)
class test_ctm_latency #(
  int RW = 2
) extends test_ctm_base #(RW);
  localparam real TARGET = 12.0;

  real t_core[4];
  real t_sys;
  real t_slow;
  real worst = 0.0;
  real sum = 0.0;
  int unsigned n_meas;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task measure_clocks();
    realtime a;
    realtime b;
    for (int c = 0; c < env.num_cores; c++) begin
      @(posedge env.cvif[c].clk);
      a = $realtime;
      repeat (10) @(posedge env.cvif[c].clk);
      b = $realtime;
      t_core[c] = (b - a) / 10.0;
    end
    @(posedge env.ctl.sys_clk);
    a = $realtime;
    repeat (10) @(posedge env.ctl.sys_clk);
    b = $realtime;
    t_sys = (b - a) / 10.0;
    t_slow = t_sys;
    for (int c = 0; c < env.num_cores; c++) if (t_core[c] > t_slow) t_slow = t_core[c];
    $display("clocks: core 0 %.1f ps, system %.1f ps, slower %.1f ps", t_core[0], t_sys, t_slow);
  endtask

  task trial(int a, int k, int ch);
    realtime t1[4];
    bit      seen[4];
    realtime t0;
    int unsigned n0;
    int unsigned guard;
    string where = $sformatf("source core %0d, comparator %0d, channel %0d", a, k, ch);
    cmp_on(k, a);
    set_in(ch, 32'(1) << (EVT_CMP0 + k));
    set_out(ch, 10'(1 << (OUT_HALT0 + a)));
    set_gate(4'(1 << ch));
    settle({where, ": before"});
    clear_status();
    mark();
    for (int b = 0; b < env.num_cores; b++) begin
      automatic int bb = b;
      seen[bb] = 0;
      fork
        begin
          @(posedge env.rc[bb].vif.halt_req);
          t1[bb] = $realtime;
          seen[bb] = 1;
        end
      join_none
    end
    n0 = inj_t[a].size();
    cmp_hit(k, a);
    t0 = inj_t[a][n0];
    guard = 0;
    for (int b = 0; b < env.num_cores; b++) begin
      while (!seen[b]) begin
        env.wait_sys(1);
        if (++guard > 2000) env.fail($sformatf("%s: no halt request at core %0d", where, b));
      end
    end
    for (int b = 0; b < env.num_cores; b++) begin
      real lat = (t1[b] - t0) / t_slow;
      real lo = 3.0 * t_core[a] + 3.0 * t_sys + 2.0 * t_core[b];
      real hi = 3.0 * t_core[a] + 4.0 * t_sys + 3.0 * t_core[b];
      $display("%s: core %0d halt request after %.0f ps = %.2f cycles of the slower clock", where,
               b, t1[b] - t0, lat);
      if (lat > worst) worst = lat;
      sum += lat;
      n_meas++;
      if (lat > TARGET)
        env.fail($sformatf(
                 "%s: core %0d: halt latency %.2f cycles, target %.0f", where, b, lat, TARGET));
      if (t1[b] - t0 < lo - 1.0 || t1[b] - t0 > hi + 1.0)
        env.fail(
          $sformatf(
          "%s: core %0d: %.0f ps outside the path's %.0f to %.0f ps", where, b, t1[b] - t0, lo, hi
          ));
    end
    settle({where, ": halted"});
    if (cur_halted() != cores())
      env.fail($sformatf("%s: cores halted %04b after the group halt", where, cur_halted()));
    cmp_off(k);
    set_gate(4'h0);
    rc_cmd(a, CMD_RESUME);
    settle({where, ": resumed"});
    if (cur_halted() != 0)
      env.fail($sformatf("%s: cores halted %04b after the group resume", where, cur_halted()));
    clear_status();
  endtask

  virtual task body();
    int unsigned trials = arg_int("TRIALS", 4);
    string ratio = arg_str("RATIO", "450_400");
    measure_clocks();
    start_bg();
    clear_matrix();
    clear_status();
    for (int i = 0; i < env.num_cores; i++) set_grp(i, 1, 2'd0, 1, 2'd0);
    for (int t = 0; t < int'(trials); t++)
      for (int a = 0; a < env.num_cores; a++) trial(a, (t * env.num_cores + a) % 8, (t + a) % 4);
    $display("halt latency: %0d measurements, mean %.2f, worst %.2f cycles of the slower clock",
             n_meas, sum / n_meas, worst);
    $display("FIGURE halt_latency_%s %.2f cycles of the slower clock", ratio, worst);
  endtask
endclass

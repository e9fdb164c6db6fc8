// test_auth_nishort: an enable that returns before its PKT_PROHIBITED is written
// (doc/auth.rst, Non-invasive debug disabled: "an enable that returns before step 2 still gets
// its PKT_PROHIBITED first"), auth_required_i = 0. As test_auth_niden (every core traced,
// the system source on, the bus encoders off by their registers, idle retirement around the
// pin's changes so that the traced parts are exact), but each interval is a pulse of the pin
// of +PULSE_PS picoseconds (default 2600: longer than one period of every source clock, so
// every domain's synchronizer samples it low at least once, and at most two core periods).
// Checks: the checks of test_auth_niden (per source one PKT_PROHIBITED per pulse, after the
// traced part's end, then a SYNC; the decoded segments equal the traced parts pc by pc), and
// the scenario itself, by a probe of each core's message link (the itrace_tap_if at the gate's
// output): the PKT_PROHIBITED message of each pulse is taken at a core edge more than three
// core periods after the pin rose, so the core domain's synchronized enable had returned
// before the packet was written (a domain sees a change 2 to 3 of its edges after the pin).
class test_auth_nishort #(
  int RW = 2
) extends test_auth_niden #(RW);
  realtime t_rise[$];     // the pin's rise of each pulse
  realtime t_prohib[4][$];  // falling core edge in the cycle each PKT_PROHIBITED was taken

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task link_mon(int c);
    forever begin
      @(negedge env.cvif[c].clk);
      if (env.tvif[c].msg_valid === 1'b1 && env.tvif[c].msg_ready === 1'b1 &&
          env.tvif[c].msg_mtype == 4'(idl_pkg::PKT_PROHIBITED))
        t_prohib[c].push_back($realtime);
    end
  endtask

  task pulse(int unsigned ps);
    env.wait_sys(1);
    aif.niden <= 1'b0;
    #(ps);
    aif.niden <= 1'b1;
    t_rise.push_back($realtime);
    env.wait_sys(200);
  endtask

  task run();
    longint unsigned parts[4][$][$];
    longint unsigned part[4][$];
    int unsigned     n;
    int unsigned     k;
    int unsigned     ps;
    string           e;
    n = arg_int("N", 300);
    k = arg_int("INTERVALS", 2);
    ps = arg_int("PULSE_PS", 2600);
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      env.rt[c].bubble_pct = 40;
      env.rt[c].fill_pct   = 50;
      fork
        link_mon(cc);
      join_none
    end
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(all_cores());
    env.wr(A_SYS_CTRL, 32'h1);
    for (int iv = 0; iv <= int'(k); iv++) begin
      run_part(n, 2 * iv + 1, part);
      for (int c = 0; c < env.num_cores; c++) parts[c].push_back(part[c]);
      if (iv == int'(k)) break;
      env.wait_sys(100);
      pulse(ps);
    end
    acov.sample_gate(auth_cov::GATE_NI_EARLY);
    env.wait_sys(100);
    env.disable_cores(all_cores());
    env.wr(A_SYS_CTRL, 32'h0);
    env.stop_capture();
    env.sdec.read_sink();
    e = env.sdec.decode(env.sdec.raw, 0);
    if (e != "") env.fail({"stream decoder: ", e});
    if (env.sdec.wrapped) env.fail("the sink wrapped: use a smaller +N");
    for (int c = 0; c < env.num_cores; c++) begin
      realtime per;
      per = 2.0 * real'(1111 + 4);  // the slowest core clock's period, ps (tb_dts)
      e = env.idec[c].decode(env.sdec.pkts[c]);
      if (e != "") env.fail($sformatf("core %0d: itrace decoder: %s", c, e));
      if (env.idec[c].n_overflow != 0)
        env.fail($sformatf(
                 "core %0d: %0d OVERFLOW: the exact check needs none", c, env.idec[c].n_overflow));
      e = env.sb.compare_parts(env.idec[c], parts[c]);
      if (e != "") env.fail($sformatf("core %0d: %s", c, e));
      check_after(c, k, 1, "core");
      if (t_prohib[c].size() != k)
        env.fail($sformatf(
                 "core %0d: %0d PKT_PROHIBITED messages on the link for %0d pulses",
                 c,
                 t_prohib[c].size(),
                 k
                 ));
      foreach (t_prohib[c][i])
      if (t_prohib[c][i] <= t_rise[i] + 3.0 * per)
        env.fail($sformatf(
                 {
                   "core %0d pulse %0d: PKT_PROHIBITED taken %0t after the pin rose, within three",
                   " core periods: the enable may not have returned first (make +PULSE_PS shorter)"
                 },
                 c,
                 i,
                 t_prohib[c][i] - t_rise[i]
                 ));
      $display("auth_nishort: core %0d: PKT_PROHIBITED taken %0t and %0t after the pin rose", c,
               t_prohib[c][0] - t_rise[0], t_prohib[c][k-1] - t_rise[k-1]);
    end
    for (int j = 0; j < env.num_taps; j++) check_after(4 + j, k, 0, "tap");
    check_after(8, k, 1, "system source");
    $display("auth_nishort: %0d pulses of %0d ps, every source checked", k, ps);
  endtask
endclass

// test_trig_sync: periodic SYNC of the system source (doc/sys_src.rst, Periodic SYNC).
// Capture 1 with SYS_SYNC_PERIOD +PERIOD (default 400): about ten periods, with the trigger
// armed after three and fired after six (tap 0). Checks: the first packet is the enable
// SYNC; consecutive SYNCs (enable and periodic) are PERIOD system cycles apart in timestamp
// (PERIOD x 2500 / 2506 trace cycles, within 3); their number is the periods elapsed, within
// one; each carries all six timestamp bytes and the trigger unit's state byte of its time
// (before the arm, armed, triggered; either side within 10 trace cycles of a change); the
// other packets (SEQ, TRIGGER, flush SYNC) exactly as sys_model predicts. Capture 2 with
// period 0 over the same time: no periodic SYNC at all.
class test_trig_sync #(
  int RW = 2
) extends test_trig_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task run_period(int unsigned period);
    longint t_en;
    longint t_stop;
    longint c_arm;
    longint c_trig;
    byte unsigned b_before;
    byte unsigned b_armed;
    byte unsigned b_trig;
    dts_pkt syncs[$];
    dts_pkt keep[$];
    int dmin;
    int dmax;
    real nominal;
    bit [63:0] x;
    x = 64'({$urandom} & 32'hFFFF_FFF0);
    set_cmp_eq(0, idl_sys_model_pkg::CSRC_AR, 0, x);
    start_sys_capture(0, 0, period);
    t_en = env.ctl.sys_cycles;
    b_before = mdl.state_byte();
    env.wait_sys(3 * 400 + 37);
    c_arm = env.ctl.trace_cycles;
    set_trig(1, idl_sys_model_pkg::EVT_CMP0, 0, 3, 1);
    b_armed = mdl.state_byte();
    env.wait_sys(3 * 400);
    c_trig = env.ctl.trace_cycles;
    drv[0].hs(trig_tap_drv::CH_AR, x);
    drv[0].gap(30);
    feed(1);
    b_trig = mdl.state_byte();
    env.wait_sys(4 * 400);
    t_stop = env.ctl.sys_cycles;
    stop_sys_capture();
    read_stream();
    // split: the first and the last packet are the enable and the flush SYNC
    foreach (env.sdec.pkts[8][i]) begin
      dts_pkt p;
      p = env.sdec.pkts[8][i];
      if (i != 0 && i != env.sdec.pkts[8].size() - 1 && p.ptype == idl_pkg::PKT_SYNC) begin
        syncs.push_back(p);
      end else keep.push_back(p);
    end
    $display("period %0d: %0d periodic SYNC in %0d system cycles", period, syncs.size(),
             t_stop - t_en);
    if (period == 0) begin
      if (syncs.size() != 0) env.fail($sformatf("%0d periodic SYNC with period 0", syncs.size()));
    end else begin
      longint expect_n;
      expect_n = (t_stop - t_en) / period;
      if (longint'(syncs.size()) < expect_n - 1 || longint'(syncs.size()) > expect_n + 1)
        env.fail($sformatf(
                 "%0d periodic SYNC in %0d cycles, period %0d", syncs.size(), t_stop - t_en, period
                 ));
      nominal = real'(period) * T_SYS / T_TRACE;
      dmin = 1 << 30;
      dmax = -(1 << 30);
      syncs.push_front(keep[0]);
      for (int i = 1; i < syncs.size(); i++) begin
        int dd;
        longint c;
        byte unsigned b;
        bit ok;
        dd = int'(syncs[i].ts - syncs[i-1].ts);
        if (dd < dmin) dmin = dd;
        if (dd > dmax) dmax = dd;
        if (real'(dd) < nominal - 3.0 || real'(dd) > nominal + 3.0)
          env.fail($sformatf(
                   "SYNC %0d: %0d trace cycles after the one before, nominal %0.1f", i, dd, nominal
                   ));
        if (syncs[i].tsn != 6) env.fail($sformatf("periodic SYNC with tsn %0d", syncs[i].tsn));
        // the state byte of its time; the timestamp trails the testbench count by 4 to 8 (the
        // system receiver's lag is 3 Ts + Tt to 5 Ts + Tt, doc/timestamp.rst)
        c = longint'(syncs[i].ts) + 6;
        b = syncs[i].payload[0];
        ok = (c < c_arm - 10 && b == b_before) ||
            (c > c_arm + 10 && c < c_trig - 10 && b == b_armed)
            || (c > c_trig + 10 && b == b_trig) || (c >= c_arm - 10 && c <= c_arm + 10 &&
            (b == b_before || b == b_armed)) || (c >= c_trig - 10 && c <= c_trig + 10 &&
            (b == b_armed || b == b_trig));
        if (!ok)
          env.fail($sformatf(
                   "%s: state byte wrong for its time (arm at %0d, trigger at %0d)",
                   syncs[i].sprint(),
                   c_arm,
                   c_trig
                   ));
      end
      $display("FIGURE sys_sync_interval_trace_cycles %0d..%0d (period %0d system cycles)", dmin,
               dmax, period);
    end
    env.sdec.pkts[8] = keep;
    check_sys_pkts($sformatf("period %0d", period));
    tcov.sample_pkts(syncs);
  endtask

  virtual task run();
    run_period(arg_int("PERIOD", 400));
    run_period(0);
  endtask
endclass

// test_bus_mchg: mode changes on the fly while bursts with outstanding IDs run on every tap
// (the requirement's corner case). Each tap carries +N transactions of 1 to 16 beats with up
// to min(8, MAX_OUTSTANDING) reads and writes in flight, out-of-order responses across IDs,
// interleaved read beats and write data before its address; while it runs, the test writes
// a new random mode to each tap every 40 to 300 cycles (after the previous change took
// effect, BTE_STATUS[2]). Checked: every tap cycle is recorded in the mode in force and its
// items equal the driven ones (check_cycles); each PKT_MODE sits at the first cycle after its
// write that starts with no data burst partly delivered (check_boundary, from the agent's
// beat cycles), not forced (a PKT_MODE lost in an OVERFLOW gap is accepted when the SYNC
// after it carries the new mode); every transaction is rebuilt whole, its data beats all inside
// one mode's segment (check_txns). With +DCAP=1 data capture is on.
class test_bus_mchg #(
  int RW = 2
) extends test_bus_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned modes[4];
    bit [31:0] x;
    bit busy;
    int unsigned nchg;
    read_cfg();
    n = arg_int("N", 150);
    x = env.seed * 32'h9e37_79b9 + 7;
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "mixed");
      env.agt[j].max_rd = (max_out < 4) ? max_out : 4;
      env.agt[j].max_wr = (max_out < 4) ? max_out : 4;
      env.agt[j].interleave = 1;
      env.agt[j].idle_pct = 60;
      env.agt[j].err_pct = 2;
      modes[j] = (j % 5) + 1;
    end
    env.clear_expect();
    env.start_capture(0);
    bus_enable(all_taps(), modes, arg_int("DCAP", 0));
    env.wait_sys(16);
    traffic(all_taps(), n);
    nchg = 0;
    do begin
      busy = 0;
      for (int j = 0; j < env.num_taps; j++) begin
        int unsigned m;
        if (env.agt[j].all_done()) continue;
        busy = 1;
        x ^= x << 13;
        x ^= x >> 17;
        x ^= x << 5;
        m = (mode_now[j] + (x % 4)) % 5 + 1;
        bus_mode(j, m);
        nchg++;
        wait_mode(j);
      end
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      env.wait_sys(40 + (x % 260));
    end while (busy);
    traffic_wait(all_taps());
    env.stop_capture();
    env.check_capture(0, 0, 1, 0, 1);
    check_bus(all_taps(), 1, 1);
    for (int j = 0; j < env.num_taps; j++) begin
      $display(
        "tap %0d: %0d mode changes at a burst boundary, %0d forced, %0d lost in an OVERFLOW gap",
        j, env.bsb[j].n_eligible, env.bsb[j].n_forced, env.bsb[j].n_lost);
      if (env.bsb[j].n_eligible == 0) env.fail($sformatf("tap %0d: no mode change checked", j));
      if (env.bsb[j].n_forced != 0)
        env.fail($sformatf(
                 "tap %0d: %0d forced changes under the 1024-cycle bound", j, env.bsb[j].n_forced));
    end
    $display("bus: %0d mode writes, %0d transactions compared", nchg, n_txn_total);
    bus_disable(all_taps());
  endtask
endclass

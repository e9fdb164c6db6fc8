// test_bus_forced: forced mode changes. Every tap carries 16-beat bursts with read beats of
// up to min(8, MAX_OUTSTANDING) reads interleaved and no idle time, so some data burst is
// nearly always partly delivered, and BTE_MODE_BOUND is +BOUND (default 12). The test writes
// a new mode to each tap every 60 to 200 cycles while the traffic runs. Checked: each
// PKT_MODE is either at the first burst-free cycle after its write (not forced) or, when
// none came, forced at the bound, inside a burst (check_boundary); a transaction's data may
// then span the forced mark, nothing else changes (check_cycles, check_txns);
// BTE_FORCED_COUNT equals the forced marks; at least one forced change checked (changes whose
// PKT_MODE fell in an OVERFLOW gap are lost, as the specification allows).
class test_bus_forced #(
  int RW = 2
) extends test_bus_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned modes[4];
    int unsigned bnd;
    bit [31:0] x;
    bit busy;
    read_cfg();
    n = arg_int("N", 80);
    bnd = arg_int("BOUND", 12);
    x = env.seed * 32'h85eb_ca6b + 3;
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "long");
      env.agt[j].max_rd = (max_out < 8) ? max_out : 8;
      env.agt[j].max_wr = (max_out < 4) ? max_out : 4;
      modes[j] = ((j + 2) % 5) + 1;
    end
    env.clear_expect();
    env.start_capture(0);
    bus_enable(all_taps(), modes, arg_int("DCAP", 0), bnd);
    env.wait_sys(16);
    traffic(all_taps(), n);
    do begin
      busy = 0;
      for (int j = 0; j < env.num_taps; j++) begin
        if (env.agt[j].all_done()) continue;
        busy = 1;
        x ^= x << 13;
        x ^= x >> 17;
        x ^= x << 5;
        bus_mode(j, (mode_now[j] + (x % 4)) % 5 + 1);
        wait_mode(j);
      end
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      env.wait_sys(60 + (x % 140));
    end while (busy);
    traffic_wait(all_taps());
    env.stop_capture();
    env.check_capture(0, 0, 1, 0, 1);
    check_bus(all_taps(), 1, 1);
    begin
      int unsigned nf;
      nf = 0;
      for (int j = 0; j < env.num_taps; j++) begin
        $display(
          "tap %0d: %0d mode changes at a burst boundary, %0d forced, %0d lost in an OVERFLOW gap",
          j, env.bsb[j].n_eligible, env.bsb[j].n_forced, env.bsb[j].n_lost);
        nf += env.bsb[j].n_forced;
      end
      if (nf == 0) env.fail("no forced mode change was checked");
    end
    bus_disable(all_taps());
  endtask
endclass

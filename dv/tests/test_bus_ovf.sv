// test_bus_ovf: overflow and recovery. Every tap runs BMODE_FC with data capture on and the
// busy profile (no idle time, interleaved reads, 8 in flight per direction) for +N
// transactions, more than the funnel can carry, so every bus encoder overflows; then +TAIL
// transactions of light traffic that must be traced whole. Checked: at least one OVERFLOW
// per tap; the rebuilt cycles and transactions have gaps only at OVERFLOW and restart at the
// SYNC after it (check_cycles, check_txns: partial completions of transactions opened in a
// gap match by ID and response only); the tail decodes to its end; BTE_OVF_COUNT equals the
// OVERFLOW packets and BTE_DROP_COUNT the sum of their counts; BTE_STATUS[3].
class test_bus_ovf #(
  int RW = 2
) extends test_bus_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned modes[4];
    read_cfg();
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "busy");
      modes[j] = arg_int("MODE", 1);
    end
    env.clear_expect();
    env.start_capture(0);
    bus_enable(all_taps(), modes, arg_int("DCAP", 1));
    env.wait_sys(16);
    traffic(all_taps(), arg_int("N", 150));
    traffic_wait(all_taps());
    for (int j = 0; j < env.num_taps; j++) profile(j, "light");
    traffic(all_taps(), arg_int("TAIL", 20));
    traffic_wait(all_taps());
    env.stop_capture();
    env.check_capture(0, 0, 1, 0, 1);
    check_bus(all_taps(), 1);
    for (int j = 0; j < env.num_taps; j++) begin
      $display("FIGURE bus_overflow_packets_tap%0d %0d", j, env.bdec[j].n_overflow);
      if (env.bdec[j].n_overflow == 0) env.fail($sformatf("tap %0d: no OVERFLOW", j));
      if (env.bdec[j].tail_ovf)
        env.fail($sformatf("tap %0d: the trace ends inside an overflow", j));
    end
    bus_disable(all_taps());
  endtask
endclass

// test_bus_noovf: the no-overflow target with bus trace (requirements, Targets): the
// 20,000-instruction loop kernel (loop20k) on every core at two retirements per cycle, with
// the bus encoders of +TAPS (default taps 0 and 1) in +MODE (5 = BMODE_MT, 4 = BMODE_BT) and
// data capture +DCAP (default off), each tap carrying the dma load dma_half of
// doc/testplan.rst for as long as the cores retire. The sink is read while it captures
// (+PIECE events per core between reads), so the whole trace is decoded and checked: each
// core's pc sequence equals its commit log, each tap's cycles and transactions equal its
// agent's. Figures, with +TAG naming the run:
//   FIGURE noovf_<tag>_overflow_packets     OVERFLOW packets of every source (target 0)
//   FIGURE noovf_<tag>_data_util_tap<j>     data beats (R and W) on tap j per cycle with traffic
//   FIGURE noovf_<tag>_txn_tap<j>           transactions traced on tap j
//   FIGURE noovf_<tag>_bus_bytes_per_cycle  sink bytes of all bus sources per cycle with traffic
// The traffic runs while the cores retire and stops (in-flight transactions complete) while
// the sink is read between pieces.
//   FIGURE noovf_<tag>_bits_per_instr       instruction-source sink bytes x 8 per instruction
// The run fails on any OVERFLOW, unless +INFO=1 (figures for information only).
class test_bus_noovf #(
  int RW = 2
) extends test_bus_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    bit [3:0] cmask;
    bit [3:0] tmask;
    int unsigned modes[4];
    int unsigned piece;
    int unsigned novf;
    longint n_instr;
    real ibytes;
    real bbytes;
    longint cyc0;
    longint cyc1;
    string tag;
    bit info;
    read_cfg();
    cmask = all_cores();
    tmask = arg_int("TAPS", 3) & all_taps();
    piece = arg_int("PIECE", 8192);
    tag = arg_str("TAG", "mt");
    info = arg_int("INFO", 0) != 0;
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "dma");
      modes[j] = arg_int("MODE", 5);
    end
    env.clear_expect();
    env.start_capture(0);
    env.start_drain();
    env.enable_cores(cmask);
    bus_enable(tmask, modes, arg_int("DCAP", 0));
    for (int c = 0; c < env.num_cores; c++) begin
      env.load_prog(c, arg_str("PROG", "loop20k"));
      env.rt[c].fill_pct = 100;
      env.rt[c].bubble_pct = 0;
    end
    env.wait_sys(16);
    cyc0 = env.agt[0].cycle;
    run_pieces_bus(cmask, tmask, piece);
    cyc1 = env.agt[0].cycle;
    env.stop_capture();
    env.check_capture(cmask, 0, 1, 0, 1);
    novf = 0;
    n_instr = 0;
    ibytes = 0.0;
    bbytes = 0.0;
    for (int c = 0; c < env.num_cores; c++) begin
      novf += env.idec[c].n_overflow;
      n_instr += env.exp[c].pcs.size();
      ibytes += env.sdec.share_of(c);
      if (env.idec[c].pcs.size() != env.rt[c].retired_pcs.size() && env.idec[c].n_overflow == 0)
        env.fail($sformatf(
                 "core %0d: %0d pcs rebuilt, %0d retired",
                 c,
                 env.idec[c].pcs.size(),
                 env.rt[c].retired_pcs.size()
                 ));
    end
    for (int j = 0; j < env.num_taps; j++) begin
      if (!tmask[j]) continue;
      if (env.bdec[j].decode(env.sdec.pkts[4+j]) != "") continue;
      novf += env.bdec[j].n_overflow;
      bbytes += env.sdec.share_of(4 + j);
      $display("FIGURE noovf_%s_data_util_tap%0d %.3f", tag, j, data_util(j, busy_cycles));
    end
    $display("%s",
             $sformatf(
               {"noovf %s: %0d instructions on %0d cores, %0d cycles with traffic (%0d in all), ",
                "%0d sink bytes"}, tag, n_instr, env.num_cores, busy_cycles, cyc1 - cyc0,
                 env.sdec.raw.size()));
    $display("FIGURE noovf_%s_bus_bytes_per_cycle %.3f", tag, bbytes / real'(busy_cycles));
    $display("FIGURE noovf_%s_bits_per_instr %.3f", tag, 8.0 * ibytes / real'(n_instr));
    $display("FIGURE noovf_%s_overflow_packets %0d", tag, novf);
    rate_figures({"noovf_", tag}, tmask);
    // Then the full check of each bus source (fails on a decoding or scoreboard mismatch).
    check_bus(tmask, 1);
    for (int j = 0; j < env.num_taps; j++)
      if (tmask[j]) $display("FIGURE noovf_%s_txn_tap%0d %0d", tag, j, env.bsb[j].n_matched);
    if (novf != 0 && !info)
      env.fail($sformatf("%s: %0d OVERFLOW packets (target: none)", tag, novf));
    bus_disable(tmask);
    env.disable_cores(cmask);
  endtask
endclass

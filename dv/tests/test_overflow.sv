// test_overflow: a dense-discontinuity stream (every slot an indirect jump to a new address,
// each a dictionary miss of several slices) on every core at full slot fill; the record rate
// exceeds what the funnel can carry, so every encoder must overflow. Checked: at least one
// OVERFLOW per core; the rebuilt trace is segment-wise a run of the driven pcs with gaps
// only at OVERFLOW and resynchronized at the following SYNC_START, then +TAIL events of
// ordinary code that must decode to the end; the reference model through its OVERFLOW
// recovery (dropped count, restart slot); ITE_STATUS[2]; ITE_OVF_COUNT equal to the
// OVERFLOW packets and ITE_DROP_COUNT equal to the sum of their counts.
class test_overflow #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    bit [3:0] mask;
    n = arg_int("N", env.depth * RW / 2);
    mask = arg_int("CORES", 15) & all_cores();
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      if (!mask[c]) continue;
      gen_dense(c, n, env.seed * 13 + c + 1);
      env.rt[c].fill_pct   = 100;
      env.rt[c].bubble_pct = 0;
    end
    env.run_cores(mask);
    // Let the funnel drain the backlog first: SINK_WPTR unchanged over 3 reads 500 system
    // cycles apart (FUN_STATUS.empty stays low while the formatter holds a partial word).
    begin
      logic [31:0] w0;
      logic [31:0] w1;
      int unsigned same;
      int unsigned polls;
      same = 0;
      polls = 0;
      env.rd(env.A_SINK_WPTR, w0);
      while (same < 3) begin
        env.wait_sys(500);
        env.rd(env.A_SINK_WPTR, w1);
        same = (w1 == w0) ? same + 1 : 0;
        w0 = w1;
        polls++;
        if (polls > 400) env.fail("the sink kept writing long after the dense stream ended");
      end
    end
    // Then ordinary code (the last dense slot is a jump, so any pc may follow): the encoder
    // must resynchronize, and the trace must end with the SYNC_END of the last pc.
    for (int c = 0; c < env.num_cores; c++) begin
      if (!mask[c]) continue;
      env.rt[c].gen_random(arg_int("TAIL", 400), env.seed * 19 + c + 1);
      env.rt[c].bubble_pct = 50;
    end
    env.run_cores(mask);
    env.stop_capture();
    env.check_capture(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      logic [31:0] st;
      logic [31:0] ovf;
      logic [31:0] drop;
      if (!mask[c]) continue;
      env.rd(env.ite_addr(c, env.O_ITE_STATUS), st);
      env.rd(env.ite_addr(c, env.O_ITE_OVF), ovf);
      env.rd(env.ite_addr(c, env.O_ITE_DROP), drop);
      $display("%s", $sformatf(
                       {"core %0d: %0d OVERFLOW packets, %0d events dropped; ITE_STATUS %08h ",
                        "ITE_OVF_COUNT %0d ITE_DROP_COUNT %0d"}, c, env.idec[c].n_overflow,
                         env.idec[c].dropped, st, ovf, drop));
      $display("FIGURE overflow_packets_core%0d %0d", c, env.idec[c].n_overflow);
      if (env.idec[c].n_overflow == 0)
        env.fail($sformatf("core %0d: dense stream without OVERFLOW", c));
      if (!st[2]) env.fail($sformatf("core %0d: ITE_STATUS %08h without overflow flag", c, st));
      if (ovf != env.idec[c].n_overflow)
        env.fail($sformatf(
                 "core %0d: ITE_OVF_COUNT %0d, %0d OVERFLOW packets in the sink",
                 c,
                 ovf,
                 env.idec[c].n_overflow
                 ));
      if (drop != env.idec[c].dropped)
        env.fail(
          $sformatf(
          "core %0d: ITE_DROP_COUNT %0d, OVERFLOW packets count %0d", c, drop, env.idec[c].dropped
          ));
    end
  endtask
endclass

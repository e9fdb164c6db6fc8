// test_reset: reset asserted while every core retires into enabled encoders and the sink
// captures. After reset: registers at their reset values (doc/registers.rst), SINK_WPTR 0,
// nothing captured; then a fresh capture of new random streams passes the full check, while
// the cores keep retiring the rest of the old streams into the disabled encoders first.
class test_reset #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    bit [3:0] mask;
    string progs[4];
    n = arg_int("N", 4000);
    mask = all_cores();
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(n, env.seed * 17 + c + 1);
      env.rt[c].done = 0;
    end
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      fork
        env.rt[cc].run();
      join_none
    end
    wait (env.rt[0].n_driven >= n / 3);
    env.reset_dut(64);
    env.rd_expect(env.A_FUN_CTRL, 0, "FUN_CTRL after reset");
    env.rd_expect(env.A_SINK_CTRL, 0, "SINK_CTRL after reset");
    env.rd_expect(env.A_SINK_WPTR, 0, "SINK_WPTR after reset");
    env.rd_expect(env.A_SINK_FILL, 0, "SINK_FILL after reset");
    env.rd_expect(env.A_FUN_SYNC_PER, 1024, "FUN_SYNC_PERIOD after reset");
    env.rd_expect(env.A_FUN_SRC_EN, (1 << env.nsrc) - 1, "FUN_SRC_EN after reset");
    for (int c = 0; c < env.num_cores; c++) begin
      env.rd_expect(env.ite_addr(c, env.O_ITE_CTRL), 0, "ITE_CTRL after reset");
      env.rd_expect(env.ite_addr(c, env.O_ITE_SYNC_PER), 1024, "ITE_SYNC_PERIOD after reset");
      env.rd_expect(env.ite_addr(c, env.O_ITE_IDLE), 64, "ITE_IDLE_CLOSE after reset");
      env.rd_expect(env.ite_addr(c, env.O_ITE_OVF), 0, "ITE_OVF_COUNT after reset");
    end
    for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
    for (int c = 0; c < env.num_cores; c++) progs[c] = "random:2000";
    env.seed = env.seed + 3;
    capture_progs(mask, progs);
  endtask
endclass

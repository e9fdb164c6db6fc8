// test_bus_reset: reset under traffic. Every tap carries mixed traffic into enabled bus
// encoders (modes FC, BT, MT, FT) and every core retires into its encoder while the sink
// captures; reset is asserted in the middle. The tap ports keep running (the bus is not
// reset). After reset: the bus encoder registers read their reset values (doc/bte.rst), the
// counters 0; then, once the ports are idle, a fresh capture of new traffic in every mode
// passes the full check.
class test_bus_reset #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam int unsigned PICK[4] = '{1, 4, 5, 2};  // mode of tap j

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned modes[4];
    read_cfg();
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "light");
      modes[j] = PICK[j];
    end
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(all_cores());
    bus_enable(all_taps(), modes, 1);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(3000, env.seed * 17 + c + 1);
      env.rt[c].done = 0;
    end
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      fork
        env.rt[cc].run();
      join_none
    end
    traffic(all_taps(), 200);
    wait (env.agt[0].n_rd + env.agt[0].n_wr >= 60);
    env.reset_dut(64);
    for (int j = 0; j < env.num_taps; j++) begin
      env.rd_expect(env.bte_addr(j, O_BTE_CTRL), 0, "BTE_CTRL after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_MODE_BOUND), 1024, "BTE_MODE_BOUND after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_CHAN_EN), 32'h1F, "BTE_CHAN_EN after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_ID_FILTER), 0, "BTE_ID_FILTER after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_CLKGATE), 32'h8000_0010, "BTE_CLKGATE after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_IDLE_CLOSE), 64, "BTE_IDLE_CLOSE after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_REC_COUNT), 0, "BTE_REC_COUNT after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_OVF_COUNT), 0, "BTE_OVF_COUNT after reset");
      env.rd_expect(env.bte_addr(j, O_BTE_ORPHAN), 0, "BTE_ORPHAN_COUNT after reset");
      mode_now[j] = 0;
    end
    traffic_wait(all_taps());
    for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
    for (int j = 0; j < env.num_taps; j++) modes[j] = (j + 2) % 5 + 1;
    env.seed = env.seed + 5;
    capture_bus(all_taps(), modes, 0, arg_int("N", 60), all_cores(), 1500, 1);
  endtask
endclass

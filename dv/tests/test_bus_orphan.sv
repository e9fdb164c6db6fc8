// test_bus_orphan: orphan responses. While every tap carries light traffic (taps in BT, MT,
// BC, FT), its agent injects +K B responses and +K single R beats (default 3 each) whose IDs
// match nothing in flight. Checked: each carries the orphan mark in the stream and no
// transaction takes it (check_cycles, check_txns); in BMODE_MT an orphan R beat is an RC
// item; BTE_ORPHAN_COUNT and BTE_STATUS[4] agree; ERR_STATUS[2] (tap protocol error, frame 0)
// is set and clears by writing 1.
class test_bus_orphan #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam int unsigned PICK[4] = '{4, 5, 3, 2};  // mode of tap j

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned modes[4];
    int unsigned k;
    logic [31:0] v;
    read_cfg();
    k = arg_int("K", 3);
    env.wr(A_ERR_STATUS, 32'h7);
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "light");
      modes[j] = PICK[j];
      env.bus_orphan_ok[j] = 1;
    end
    env.clear_expect();
    env.start_capture(0);
    bus_enable(all_taps(), modes, arg_int("DCAP", 1));
    env.wait_sys(16);
    traffic(all_taps(), arg_int("N", 30));
    for (int unsigned i = 0; i < 2 * k; i++) begin
      env.wait_sys(60 + 37 * i);
      for (int j = 0; j < env.num_taps; j++) env.agt[j].inject_orphan(i % 2);
    end
    traffic_wait(all_taps());
    env.stop_capture();
    env.check_capture(0, 0, 1, 0, 1);
    check_bus(all_taps(), 1);
    for (int j = 0; j < env.num_taps; j++) begin
      int unsigned orph;
      orph = 0;
      foreach (env.bsb[j].ecyc[i])
      orph += env.bsb[j].ecyc[i].marks[2] + env.bsb[j].ecyc[i].marks[3];
      $display("tap %0d: %0d orphans injected, %0d marked", j, env.agt[j].orphans.size(), orph);
      if (orph != env.agt[j].orphans.size())
        env.fail($sformatf(
                 "tap %0d: %0d orphans injected, the tracker rules mark %0d",
                 j,
                 env.agt[j].orphans.size(),
                 orph
                 ));
      if (orph != 2 * k) env.fail($sformatf("tap %0d: %0d orphans, %0d injected", j, orph, 2 * k));
      env.bus_orphan_ok[j] = 0;
    end
    env.rd(A_ERR_STATUS, v);
    if (!v[2]) env.fail($sformatf("ERR_STATUS %08h: tap protocol error not set after orphans", v));
    env.wr(A_ERR_STATUS, 32'h4);
    env.rd(A_ERR_STATUS, v);
    if (v[2]) env.fail($sformatf("ERR_STATUS %08h: tap protocol error not cleared", v));
    bus_disable(all_taps());
  endtask
endclass

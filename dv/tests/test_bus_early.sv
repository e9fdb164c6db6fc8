// test_bus_early: write responses before the last beat of their write data (doc/axi_tracker.rst,
// Writes, early write response; doc/stream.rst, XMARK). While every tap carries light traffic
// (taps in BT, MT, BC, BT), its agent's slave answers +K writes (default 3) of at least two
// beats as soon as their address and first beat are taken; the master still sends the other
// beats. Checked, with no OVERFLOW allowed: every cycle's XMARK against the tracker rules
// (an early response of a tracked write is marked e, and completes its write, whose remaining
// beats still follow in the write-data order: check_cycles, check_txns, every transaction
// rebuilt whole); at least
// one early response per tap; BTE_EARLY_B_COUNT and BTE_STATUS[4] agree; frame 0
// ERR_STATUS[2] (tap protocol error) and IRQ_STATUS[2] are set and clear by writing 1.
class test_bus_early #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam int unsigned PICK[4] = '{4, 5, 3, 4};  // mode of tap j (no FT: it overflows)
  localparam logic [16:0] A_IRQ_STATUS = 17'h00020;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned modes[4];
    int unsigned k;
    logic [31:0] v;
    read_cfg();
    chk_xm = 1;
    k = arg_int("K", 3);
    env.wr(A_ERR_STATUS, 32'h1F);
    env.wr(A_IRQ_STATUS, 32'h4);
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "light");
      env.agt[j].len_max = 7;
      modes[j] = PICK[j];
      env.bus_early_ok[j] = 1;
    end
    env.clear_expect();
    env.start_capture(0);
    bus_enable(all_taps(), modes, arg_int("DCAP", 1));
    env.wait_sys(16);
    for (int j = 0; j < env.num_taps; j++) env.agt[j].early_b_n = k;
    traffic(all_taps(), arg_int("N", 40));
    traffic_wait(all_taps());
    env.stop_capture();
    env.check_capture(0, 0, 1, 0, 1);
    check_bus(all_taps(), 0);
    for (int j = 0; j < env.num_taps; j++) begin
      $display(
        "tap %0d: %0d early write responses by the tracker rules, %0d rebuilt, %0d left to inject",
        j, env.bsb[j].n_xm[env.bsb[j].XM_WR_EARLY], env.bdec[j].n_early, env.agt[j].early_b_n);
      if (env.bsb[j].n_xm[env.bsb[j].XM_WR_EARLY] == 0)
        env.fail($sformatf("tap %0d: no early write response reached the tracker", j));
      if (env.bdec[j].n_early != env.bsb[j].n_xm[env.bsb[j].XM_WR_EARLY])
        env.fail($sformatf(
                 "tap %0d: %0d early marks rebuilt, %0d expected",
                 j,
                 env.bdec[j].n_early,
                 env.bsb[j].n_xm[env.bsb[j].XM_WR_EARLY]
                 ));
      env.bus_early_ok[j] = 0;
    end
    env.rd(A_ERR_STATUS, v);
    if (!v[2])
      env.fail($sformatf("ERR_STATUS %08h: tap protocol error not set by early responses", v));
    env.rd(A_IRQ_STATUS, v);
    if (!v[2]) env.fail($sformatf("IRQ_STATUS %08h: error interrupt not set", v));
    env.wr(A_ERR_STATUS, 32'h4);
    env.rd(A_ERR_STATUS, v);
    if (v[2]) env.fail($sformatf("ERR_STATUS %08h: tap protocol error did not clear", v));
  endtask
endclass

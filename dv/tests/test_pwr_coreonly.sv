// test_pwr_coreonly: a subsystem quiesce with a partial funnel word whose only usable inputs
// would be those of quiesced cores (doc/pwr.rst, Subsystem quiesce, Usable inputs, Flush again;
// doc/funnel.rst, Power-controller status: with no usable input the partial word stays in the
// accumulator over the stop). PWR_TIMEOUT 0, both sinks capture, the cores' encoders and the
// system source off. Per round (+ROUNDS, default 2): every core quiesced on its own channel
// (QREQn low, each accepted) and kept so; tap +TAP (default 0) in BMODE_BT or BMODE_MT
// (alternating from +BMODE, default bt) carries single legal transactions (one read or one write
// burst of up to 16 beats, responses 1 to 4 cycles later, the bus idle between them) 300 system
// cycles apart until FUN_STATUS.EMPTY reads 0 (at most +MAX_TXN, default 8, else the run
// fails); FUN_SRC_EN is written with the cores' bits only; 100 cycles later the SoC lowers
// sys_qreq_ni, the bus staying idle. Checked: the accept (a deny fails; a hang fails 50 us after
// the request, with the status registers printed); after the exit FUN_STATUS.EMPTY still 0 (the
// partial word kept); then the tap's input enabled again, every core's exit, both sinks
// stopped with SYNC (whose flush pads the word), byte-equal up to the shorter, decoded, and
// the bus scoreboard over every cycle and transaction of the tap, with no OVERFLOW.
class test_pwr_coreonly #(
  int RW = 2
) extends test_pwr_reflush #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned rounds;
    int unsigned max_txn;
    int unsigned z[5];
    logic [31:0] all_en;
    bit [3:0] cmask;
    bit [3:0] tmask;
    string bmode;
    tap_test_start(2, rounds, bmode);
    for (int i = 0; i < 5; i++) z[i] = 0;
    max_txn = arg_int("MAX_TXN", 8);
    all_en = (32'(1) << env.nsrc) - 1;
    cmask  = all_cores();
    tmask  = 4'(1) << tap;
    wait_all_run();
    env.wr(A_PWR_TIMEOUT, 0);
    for (int r = 0; r < rounds; r++) begin
      int unsigned modes[4];
      int unsigned n_txn;
      qres_e res;
      qres_e r2;
      longint t_req;
      logic [31:0] fs;
      string ctx;
      ctx = $sformatf("round %0d", r);
      for (int j = 0; j < 4; j++) modes[j] = 0;
      modes[tap] = ((bmode == "mt") != (r % 2 == 1)) ? idl_pkg::BMODE_MT : idl_pkg::BMODE_BT;
      single_profile();
      env.clear_expect();
      ms.start_msink(0, 1);
      bus.bus_enable(tmask, modes, 0);
      env.wait_sys(16);
      for (int c = 0; c < env.num_cores; c++) begin
        q[c].request(res);
        if (res != qch_ctrl_model::QRES_ACCEPT)
          env.fail($sformatf("%s: quiesce of core %0d: %s", ctx, c, res.name()));
      end
      n_txn = 0;
      do begin
        if (n_txn == max_txn)
          env.fail($sformatf("%s: FUN_STATUS.EMPTY still 1 after %0d transactions", ctx, n_txn));
        env.agt[tap].run(1);
        env.agt[tap].idle();
        n_txn++;
        env.wait_sys(300);
        env.rd(env.A_FUN_STATUS, fs);
      end while (fs[0]);
      env.wr(env.A_FUN_SRC_EN, 32'(cmask));
      env.wait_sys(100);
      fork
        request_sys(res);
        begin
          wait (q[SYS].vif.qreq_n === 1'b0);
          t_req = $time;
          wait_answer(t_req, HANG_PS, $sformatf(
                      "the request (%s, %0d transactions; only quiesced cores enabled)", ctx, n_txn
                      ));
        end
      join
      check_accept(res, ctx);
      $display("%s: %s (%s): %0d transactions; accepted %0d ns after the request", name, ctx,
               (modes[tap] == idl_pkg::BMODE_MT) ? "MT" : "BT", n_txn,
               (longint'(acc_t[SYS][$]) - t_req) / 1000);
      q[SYS].wait_cycles($urandom_range(20, 200));
      q[SYS].exit(r2);
      env.rd(env.A_FUN_STATUS, fs);
      if (fs[0])
        env.fail($sformatf("%s: FUN_STATUS %08h after the exit: the partial word is gone", ctx, fs
                 ));
      env.wr(env.A_FUN_SRC_EN, all_en);
      for (int c = 0; c < env.num_cores; c++) q[c].exit(r2);
      env.wait_sys(100);
      check_round(ctx, 4'b0000, 1, 0);
      bus.bus_disable(tmask);
    end
    check_counters(z, z);
    $display("%s", q[SYS].summary());
  endtask
endclass

// test_tport_clkstop: tp_clk stopped while the port is disabled, then started again
// (doc/tport.rst, Registers: without a running tp_clk the trace side ignores the port while
// EN is 0; doc/integration.rst, Trace port: the pins are registers of the port clock). With
// +PRE=1 (default) a first capture runs through the port and is checked whole
// (tport_test.capture_port); then TP_CTRL.EN is cleared, TP_ON seen 0, and the bench's tp_clk
// is held low (tport_clk_if.hold) for +STOP_CYC system cycles. While it is stopped: no
// tp_clk edge; frame 10 answers (TP_CONFIG, the port filter written and read back); an
// on-chip sink capture of +PROGS on every core runs and passes the full check (the disabled
// port's branch does not hold back the funnel); with +QUIESCE=1 (default) a subsystem
// quiesce is accepted (the drain wait ignores the disabled port) and exited. Then tp_clk
// runs again and, after +RUN_CYC port cycles, a capture through the port at width +LW and
// framing +CTL is checked whole: fill words and a TP_SYNC (or an idle cycle) first, the
// port's words equal to the sink stream, each core's pc sequence equal to its commit log,
// TP_BYTES and TP_STATUS after the stop with flush.
class test_tport_clkstop #(
  int RW = 2
) extends tport_vt_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w, ck);
  endfunction

  virtual task run();
    string items[$];
    string progs[4];
    bit [3:0] cmask;
    int unsigned l;
    int unsigned ct;
    int unsigned stop_cyc;
    longint n0;
    longint n1;
    logic [31:0] v;
    read_cfg();
    check_config();
    split(arg_str("PROGS", "crc32,trap_timer"), items);
    cmask = all_cores();
    for (int c = 0; c < env.num_cores; c++) progs[c] = items[c%items.size()];
    l = arg_int("LW", max_lw);
    ct = arg_int("CTL", 0);
    stop_cyc = arg_int("STOP_CYC", 4000);
    if (arg_int("PRE", 1) != 0) begin
      capture_port(l, ct, 9'h1FF, cmask, progs, 0, 2048, 0);
      for (int c = 0; c < env.num_cores; c++) progs[c] = items[(c+1)%items.size()];
    end
    // Port disabled and seen off, then the clock stopped.
    tp_off();
    ck.hold = 1'b1;
    env.wait_sys(8);
    n0 = tpc.n_cycles;
    env.wait_sys(stop_cyc);
    n1 = tpc.n_cycles;
    if (n1 != n0)
      tp_fail($sformatf("tp_clk held: %0d port cycles in %0d system cycles", n1 - n0, stop_cyc));
    // Frame 10 in the trace domain answers without the port clock.
    check_config();
    env.wr(A_REPL_FILTER_TPORT, 32'h0A5);
    env.rd(A_REPL_FILTER_TPORT, v);
    if (v != 32'h0A5) tp_fail($sformatf("REPL_FILTER_TPORT reads %03h after a write of 0A5", v));
    env.wr(A_REPL_FILTER_TPORT, 32'h1FF);
    // A sink capture, not held back by the port.
    capture_progs(cmask, progs, 2048, 0);
    env.disable_cores(cmask);
    if (arg_int("QUIESCE", 1) != 0) begin
      qch_ctrl_model::qres_e res;
      for (int c = 0; c < env.num_cores; c++) env.note_flush(c, 1);
      env.qsys.request(res);
      if (res != qch_ctrl_model::QRES_ACCEPT)
        tp_fail($sformatf(
                "subsystem quiesce with the port disabled and tp_clk stopped: %s", res.name()));
      env.qsys.wait_cycles(64);
      env.qsys.exit(res);
      if (res != qch_ctrl_model::QRES_ACCEPT) tp_fail("exit from the quiesce ended by a reset");
    end
    // tp_clk runs again.
    ck.hold = 1'b0;
    wait_tp(arg_int("RUN_CYC", 16));
    vcov.cg_clkstop.sample(ct);
    for (int c = 0; c < env.num_cores; c++) progs[c] = items[(c+2)%items.size()];
    capture_port(l, ct, 9'h1FF, cmask, progs, 0, 2048, 0);
    for (int c = 0; c < env.num_cores; c++) check_pcs_of(c, progs[c]);
  endtask

  // The pcs the monitor saw are the program's (the port's rebuilt pcs were compared with the
  // monitor's by the full check).
  function void check_pcs_of(int c, string prog);
    if (env.exp[c].pcs.size() != env.rt[c].retired_pcs.size())
      tp_fail($sformatf(
              "core %0d: the monitor saw %0d retired pcs, %s has %0d",
              c,
              env.exp[c].pcs.size(),
              prog,
              env.rt[c].retired_pcs.size()
              ));
  endfunction
endclass

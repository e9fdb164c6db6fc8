// test_pwr_pwrup: the debugger's power-up handshake at the top level (doc/jtag.rst, Power-up
// handshake; doc/pwr.rst, Debug power-up request), driven through the JTAG agent's DPCSR scans
// and the subsystem's Q-Channel controller model, with every wake source of PWR_WAKE_EN off:
// - wake: the subsystem quiesced and stopped (no gated clock edge); DPCSR.PWRUPREQ set raises
//   sys_qactive_o; PWRUPACK reads 0 until the SoC has taken the subsystem out of the stop, then
//   1 (the register space answers over JTAG and APB);
// - deny: while the request is held, every subsystem quiesce request is denied (+DENIES
//   requests, default 3) and PWRUPACK stays 1;
// - release: PWRUPREQ cleared, PWRUPACK reads 0 and the next subsystem quiesce is accepted
//   (the subsystem stops again);
// - a request set while the subsystem runs is acknowledged at once (within two DPCSR scans);
// - the accept and deny counters against the controllers' counts.
// +STOP_CLK=1: the SoC also stops the system and trace input clocks after each accept (the
// request must wake the subsystem with its clocks stopped).
class test_pwr_pwrup #(
  int RW = 2
) extends test_pwr_base #(RW);
  localparam int unsigned ACK_SCANS = 2;  // DPCSR scans within which PWRUPACK follows

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function bit ack(logic [7:0] csr);
    return csr[jtag_bfm::CSR_PWRUPACK];
  endfunction

  // Reads DPCSR until PWRUPACK is want, at most ACK_SCANS scans.
  task expect_ack(bit want, string where);
    logic [7:0] csr;
    for (int unsigned n = 0; n < ACK_SCANS; n++) begin
      env.jtag.read_status(csr);
      if (ack(csr) == want) return;
    end
    env.fail($sformatf(
             "%s: DPCSR %08b, PWRUPACK not %0d within %0d scans", where, csr, want, ACK_SCANS));
  endtask

  // The register space answers: frame 0's ID register through DPACC and through APB.
  task check_reachable(string where);
    logic [31:0] dj;
    logic [31:0] da;
    logic [2:0]  st;
    env.rd(env.A_ID, da);
    env.jtag.read(env.A_ID, dj, st);
    if (st != jtag_bfm::ST_OK) env.fail($sformatf("%s: DPACC read of ID: status %03b", where, st));
    if (dj != da) env.fail($sformatf("%s: DPACC read of ID %08h, APB %08h", where, dj, da));
  endtask

  // Subsystem quiesce that must be accepted; optionally the SoC stops the input clocks.
  task stop_subsystem(bit stop_clk, string where);
    qres_e res;
    request_sys(res);
    if (res != qch_ctrl_model::QRES_ACCEPT)
      env.fail($sformatf("%s: subsystem quiesce %s", where, res.name()));
    if (stop_clk) q[SYS].stop_clock();
    idle_window(100);
  endtask

  virtual task run();
    int unsigned denies = arg_int("DENIES", 3);
    bit stop_clk = arg_int("STOP_CLK", 0) != 0;
    int unsigned z[5];
    logic [7:0] csr;
    qres_e res;
    qres_e r2;
    bit seen;
    setup();
    for (int i = 0; i < 5; i++) z[i] = 0;
    env.wr(A_PWR_WAKE_EN, 0);
    env.wait_sys(16);

    // Wake from a stop by the request alone.
    stop_subsystem(stop_clk, "before the request");
    env.jtag.set_pwrup(1, csr);
    q[SYS].wait_active(2000, seen);
    if (!seen) env.fail("PWRUPREQ set while stopped: sys_qactive_o did not rise");
    env.jtag.read_status(csr);
    if (ack(csr)) env.fail($sformatf("DPCSR %08b: PWRUPACK while the subsystem is stopped", csr));
    if (q[SYS].state() != qch_ctrl_model::Q_STOPPED) env.fail("subsystem left Q_STOPPED by itself");
    q[SYS].exit(r2);
    expect_ack(1, "after the exit");
    check_reachable("after the wake");
    $display("%s: woken by PWRUPREQ alone (PWR_WAKE_EN 0)%s", name,
             stop_clk ? ", input clocks stopped" : "");

    // Deny while held.
    for (int unsigned k = 0; k < denies; k++) begin
      env.wait_sys($urandom_range(8, 200));
      request_sys(res);
      if (res != qch_ctrl_model::QRES_DENY)
        env.fail($sformatf("subsystem quiesce %0d with PWRUPREQ held: %s", k, res.name()));
      q[SYS].wait_cycles(q[SYS].rand_range(1, 8));
      q[SYS].exit(r2);
      env.jtag.read_status(csr);
      if (!ack(csr)) env.fail($sformatf("DPCSR %08b after deny %0d: PWRUPACK fell", csr, k));
      check_reachable($sformatf("after deny %0d", k));
    end
    $display("%s: %0d subsystem quiesce requests denied while PWRUPREQ was held", name, denies);

    // Release: the subsystem stops again.
    env.jtag.set_pwrup(0, csr);
    expect_ack(0, "after the release");
    env.wait_sys(32);
    stop_subsystem(stop_clk, "after the release");
    q[SYS].exit(r2);
    wait_all_run();

    // A request while the subsystem runs: acknowledged at once, then released.
    env.jtag.set_pwrup(1, csr);
    expect_ack(1, "request while running");
    request_sys(res);
    if (res != qch_ctrl_model::QRES_DENY)
      env.fail($sformatf("subsystem quiesce with PWRUPREQ set while running: %s", res.name()));
    q[SYS].exit(r2);
    env.jtag.set_pwrup(0, csr);
    expect_ack(0, "second release");
    wait_all_run();
    check_counters(z, z);
    $display("%s: %s", name, q[SYS].summary());
  endtask
endclass

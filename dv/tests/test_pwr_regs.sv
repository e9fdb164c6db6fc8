// test_pwr_regs: frame 7 of the power controller against doc/pwr.rst (Registers).
// - Reset values of every register (fields of cores at or above NUM_CORES as specified:
//   status and counters 0, PWR_QREQ bits 1).
// - Read/write registers: random values with full and with random byte strobes read back
//   under their field masks; read-only registers ignore writes, without PSLVERR; offsets not
//   listed answer PSLVERR on reads and writes and change nothing.
// - Live fields: PWR_QREQ while a core and the subsystem hold QREQn low; PWR_STATUS in
//   Q_STOPPED (QACCEPTn low, the core's root gate request) and in Q_DENIED (QDENY, not a
//   time-out) with CORE_Q_EN or SYS_Q_EN clear ("not served": denied); the accept and deny
//   counters against the controllers' counts; the debugger's power-up request denies the
//   subsystem quiesce, which is accepted once it is cleared.
class test_pwr_regs #(
  int RW = 2
) extends test_pwr_base #(RW);
  localparam logic [31:0] SINK_GATES = 32'h0006_0000;  // PWR_STATUS [18:17]

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task expect_err(bit wr, logic [16:0] a);
    bit err;
    logic [31:0] d;
    if (wr) env.apb.write(a, $urandom(), 4'hF, err);
    else env.apb.read(a, d, err);
    if (!err)
      env.fail($sformatf(
               "frame 7 offset %03h: %s answered without PSLVERR", a[11:0], wr ? "write" : "read"));
  endtask

  function logic [31:0] strb_merge(logic [31:0] old, logic [31:0] nw, logic [3:0] strb);
    logic [31:0] r;
    for (int b = 0; b < 4; b++) r[8*b+:8] = strb[b] ? nw[8*b+:8] : old[8*b+:8];
    return r;
  endfunction

  task check_rw(logic [16:0] a, logic [31:0] mask, logic [31:0] rst_val, string nm);
    logic [31:0] cur;
    cur = rst_val;
    env.rd_expect(a, rst_val, {nm, " at reset"});
    for (int i = 0; i < 8; i++) begin
      logic [31:0] v;
      logic [3:0] strb;
      bit err;
      v = $urandom();
      strb = (i < 2) ? 4'hF : 4'($urandom_range(0, 15));
      env.apb.write(a, v, strb, err);
      if (err) env.fail($sformatf("%s: PSLVERR on a write", nm));
      cur = strb_merge(cur, v, strb) & mask;
      env.rd_expect(a, cur, $sformatf("%s after a write of %08h, strobes %1h", nm, v, strb));
    end
    env.wr(a, rst_val);
    env.rd_expect(a, rst_val, {nm, " restored"});
  endtask

  // Read-only register a: value exp_v outside the bits of ign (live bits not checked here).
  task check_ro(logic [16:0] a, logic [31:0] exp_v, string nm, logic [31:0] ign = 0);
    bit err;
    logic [31:0] d;
    env.rd(a, d);
    if ((d & ~ign) != (exp_v & ~ign))
      env.fail($sformatf("%s: read %08h, expected %08h", nm, d, exp_v));
    env.apb.write(a, ~exp_v, 4'hF, err);
    if (err) env.fail($sformatf("%s: PSLVERR on a write to a read-only register", nm));
    env.rd(a, d);
    if ((d & ~ign) != (exp_v & ~ign))
      env.fail($sformatf("%s after a write: read %08h, expected %08h", nm, d, exp_v));
  endtask

  // PWR_STATUS with the sink gate bits [18:17] masked out.
  task status_expect(logic [31:0] exp_v, string why);
    logic [31:0] d;
    env.rd(A_PWR_STATUS, d);
    if ((d & ~SINK_GATES) != exp_v) env.fail($sformatf("PWR_STATUS %08h %s", d, why));
  endtask

  // The debugger's power-up request set: the subsystem quiesce is denied; then cleared.
  task pwrup_deny(output logic [7:0] csr);
    qres_e res;
    qres_e r2;
    env.jtag.set_pwrup(1, csr);
    for (int n = 0; !csr[jtag_bfm::CSR_PWRUPACK]; n++) begin
      if (n > 20) env.fail($sformatf("DPCSR %08b: no PWRUPACK", csr));
      env.jtag.read_status(csr);
    end
    env.wait_sys(16);
    q[SYS].request(res);
    if (res != qch_ctrl_model::QRES_DENY)
      env.fail($sformatf("subsystem quiesce with DPCSR.PWRUPREQ set: %s", res.name()));
    q[SYS].exit(r2);
    env.jtag.set_pwrup(0, csr);
    env.wait_sys(64);
  endtask

  virtual task run();
    logic [31:0] d;
    logic [31:0] qreq_idle;
    logic [31:0] core_mask;
    qres_e res;
    qres_e r2;
    int unsigned z[5];
    logic [11:0] ofs[8];
    logic [7:0] csr;
    setup();
    for (int i = 0; i < 5; i++) z[i] = 0;
    core_mask = 32'((1 << env.num_cores) - 1);
    qreq_idle = 32'h0000_010F;
    // Reset values
    check_rw(A_PWR_CTRL, 32'h7, 32'h7, "PWR_CTRL");
    check_rw(A_PWR_WAKE_EN, 32'hF, 32'hF, "PWR_WAKE_EN");
    check_rw(A_PWR_TIMEOUT, 32'hFFFF, 32'h400, "PWR_TIMEOUT");
    check_rw(A_PWR_SRC_IDLE, 32'hFFFF, 32'h10, "PWR_SRC_IDLE");
    check_ro(A_PWR_STATUS, 0, "PWR_STATUS", SINK_GATES);
    check_ro(A_PWR_QREQ, qreq_idle, "PWR_QREQ");
    for (int c = 0; c < 4; c++) check_ro(core_cnt_addr(c), 0, $sformatf("PWR_CORE_CNT[%0d]", c));
    check_ro(A_PWR_SYS_CNT, 0, "PWR_SYS_CNT");
    // Offsets not listed
    ofs = '{12'h018, 12'h01C, 12'h034, 12'h038, 12'h040, 12'h100, 12'h7FC, 12'hFFC};
    foreach (ofs[i]) begin
      expect_err(1, 17'h07000 + 17'(ofs[i]));
      expect_err(0, 17'h07000 + 17'(ofs[i]));
    end
    env.rd_expect(A_PWR_CTRL, 32'h7, "PWR_CTRL after writes to offsets not listed");
    env.rd_expect(A_PWR_TIMEOUT, 32'h400, "PWR_TIMEOUT after writes to offsets not listed");

    // Live fields: a core request held (the accept takes a flush of an idle encoder).
    for (int c = 0; c < env.num_cores; c++) begin
      env.note_flush(c, 1);
      q[c].request(res);
      if (res != qch_ctrl_model::QRES_ACCEPT) env.fail($sformatf("core %0d: not accepted", c));
      env.wait_sys(8);
      env.rd(A_PWR_QREQ, d);
      if (d != (qreq_idle & ~(32'h1 << c)))
        env.fail($sformatf("PWR_QREQ %08h with core %0d's QREQn low", d, c));
      status_expect((32'h1 << c) | (32'h1 << (20 + c)), $sformatf("with core %0d in Q_STOPPED", c));
      q[c].exit(r2);
      env.wait_sys(8);
      status_expect(0, "after the exit");
      env.rd_expect(A_PWR_QREQ, qreq_idle, "PWR_QREQ after the exit");
    end
    // Not served: CORE_Q_EN clear denies every core request, SYS_Q_EN the subsystem's.
    env.wr(A_PWR_CTRL, 32'h6);
    env.wait_sys(8);
    for (int c = 0; c < env.num_cores; c++) begin
      q[c].request(res);
      if (res != qch_ctrl_model::QRES_DENY)
        env.fail($sformatf("core %0d: accepted with CORE_Q_EN clear", c));
      env.wait_sys(8);
      status_expect(32'h1 << (4 + c), $sformatf("with core %0d in Q_DENIED (not served)", c));
      q[c].exit(r2);
    end
    env.wr(A_PWR_CTRL, 32'h5);
    env.wait_sys(8);
    q[SYS].request(res);
    if (res != qch_ctrl_model::QRES_DENY) env.fail("subsystem: accepted with SYS_Q_EN clear");
    env.wait_sys(8);
    env.rd(A_PWR_QREQ, d);
    if (d != (qreq_idle & ~32'h100)) env.fail($sformatf("PWR_QREQ %08h with QREQn low", d));
    status_expect(32'h200, "with the subsystem in Q_DENIED");
    q[SYS].exit(r2);
    env.wr(A_PWR_CTRL, 32'h7);
    env.wait_sys(8);
    // +PWRUP=1: the debugger's power-up request (DPCSR.PWRUPREQ) denies the subsystem
    // quiesce; without it the quiesce is accepted.
    if (arg_int("PWRUP", 0) != 0) pwrup_deny(csr);
    q[SYS].request(res);
    if (res != qch_ctrl_model::QRES_ACCEPT)
      env.fail($sformatf("subsystem quiesce with nothing open: %s", res.name()));
    q[SYS].wait_cycles(20);
    q[SYS].exit(r2);
    env.wait_sys(8);
    env.rd(A_PWR_STATUS, d);
    if ((d & ~SINK_GATES) != 0) env.fail($sformatf("PWR_STATUS %08h after the exit", d));
    wait_all_run();
    check_counters(z, z);
    // Read-only fields after the traffic, writes still ignored.
    check_ro(A_PWR_STATUS, 0, "PWR_STATUS", SINK_GATES);
    check_ro(A_PWR_QREQ, qreq_idle, "PWR_QREQ");
    for (int c = env.num_cores; c < 4; c++)
      check_ro(core_cnt_addr(c), 0, $sformatf("PWR_CORE_CNT[%0d] (no such core)", c));
    // Idle sinks (no capture): both gates closed with SRC_CG_EN set, open with it clear.
    env.wait_sys(40);
    env.rd(A_PWR_STATUS, d);
    if (d[18:17] != 2'b11) env.fail($sformatf("PWR_STATUS %08h: idle sinks not gated", d));
    env.wr(A_PWR_CTRL, 32'h3);
    env.wait_sys(40);
    env.rd(A_PWR_STATUS, d);
    if (d[18:17] != 2'b00)
      env.fail($sformatf("PWR_STATUS %08h: sinks gated with SRC_CG_EN clear", d));
    env.wr(A_PWR_CTRL, 32'h7);
    $display("%s: frame 7 checked; %s; %s", name, q[0].summary(), q[SYS].summary());
    if (core_mask == 0) env.fail("no core");
  endtask
endclass

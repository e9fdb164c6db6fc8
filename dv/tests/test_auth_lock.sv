// test_auth_lock: the locked debug-access path (doc/auth.rst, Authentication required: the locked
// debug-access path). With auth_required_i = 1 from reset, through JTAG: frame 0 and frame 11 are
// read and written; a read and a write of one register of every other frame (every unit frame of
// the configuration and the reserved frames 10, 12 to 15, 28 to 31) and a write to each policy
// register are refused with the locked cause (ERROR, DPCSR.ERRCAUSE 3, DAP_ERR.LOCKED,
// DAP_ERR_ADDR) and counted in AUTH_DENIED; DAP_CTRL.EN = 0 takes precedence (cause refused, not
// counted). The APB host reaches every one of those registers meanwhile (never locked), policy
// writes included. Then the strap falls: the effective level is invasive (everything, policy writes
// too); it rises again: locked again, the level register never having changed.
class test_auth_lock #(
  int RW = 2
) extends test_auth_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // One register per frame other than 0 and 11: frames 1 to 10, 12 to 15, and the unit frames
  // of every core, tap encoder and monitor of the configuration (offset 0, or a writable one).
  function void other_frames(ref logic [16:0] addrs[$]);
    addrs.delete();
    for (int f = 1; f < 16; f++) if (f != 11) addrs.push_back(17'(f) << 12);
    for (int c = 0; c < env.num_cores; c++) addrs.push_back(17'(16 + c) << 12);
    for (int j = 0; j < env.num_taps; j++) begin
      addrs.push_back(17'(20 + j) << 12);
      addrs.push_back(17'(24 + j) << 12);
    end
    for (int f = 28; f < 32; f++) addrs.push_back(17'(f) << 12);
  endfunction

  function bit reserved(logic [16:0] a);
    return a[16:12] == 10 || (a[16:12] >= 12 && a[16:12] < 16) || a[16:12] >= 28;
  endfunction

  task run();
    logic [16:0] addrs[$];
    logic [31:0] d;
    logic [31:0] s;
    logic [2:0]  st;
    logic [7:0]  csr;
    start_rng();
    // The strap was high from before reset (tb_dts); the level is locked.
    status(s, 1);
    if (s[1:0] !== 2'(L_LOCKED) || !s[S_REQUIRED] || !s[S_DBGEN] || !s[S_NIDEN])
      fail($sformatf("AUTH_STATUS after reset %08h: expected LEVEL 0, REQUIRED, DBGEN, NIDEN", s));
    if (s[S_NONCE_VALID] || s[S_RNG_WAIT] || s[S_BUSY] || s[S_LOCKOUT] || s[10:9] != 0)
      fail($sformatf("AUTH_STATUS after reset %08h: a flag set", s));
    // Frames 0 and 11 reachable through JTAG.
    jread_expect(A_ID, ID_VALUE, "ID (frame 0, locked)");
    jwrite(A_IRQ_ENABLE, 32'h0);
    jread_expect(aaddr(O_DEVID), IDCODE, "AUTH_DEVID");
    jread_expect(aaddr(O_MAX_FAIL), 32'd4, "AUTH_MAX_FAIL reset value");
    jread_expect(aaddr(O_LOCKOUT_BASE), 32'd256, "AUTH_LOCKOUT_BASE reset value");
    jread_expect(aaddr(O_POLICY_LOCK), 32'd0, "AUTH_POLICY_LOCK reset value");
    jread_expect(aaddr(O_FAILS), 32'd0, "AUTH_FAILS reset value");
    jread_expect(aaddr(O_DENIED), 32'd0, "AUTH_DENIED reset value");
    jwrite(aaddr(O_RESP_LO), 32'h1234_5678);
    jread_expect(aaddr(O_RESP_LO), 32'h0, "AUTH_RESP_LO (write-only)");
    csr_expect("after frames 0 and 11", 0, CAUSE_NONE, 0);
    // Every other frame refused, reads and writes; policy writes refused; policy reads allowed.
    other_frames(addrs);
    foreach (addrs[i]) begin
      expect_locked(addrs[i], 0, $sformatf("read of frame %0d", addrs[i][16:12]));
      expect_locked(addrs[i], 1, $sformatf("write of frame %0d", addrs[i][16:12]));
    end
    for (logic [11:0] o = O_MAX_FAIL; o <= 12'h07C; o += 4) begin
      expect_locked(aaddr(o), 1, $sformatf("write of policy offset %03h", o));
      if (o <= O_POLICY_LOCK) expect_allowed(aaddr(o), 0, 0, "policy read (locked)");
    end
    env.rd_expect(aaddr(O_MAX_FAIL), 32'd4, "AUTH_MAX_FAIL after refused writes");
    env.rd_expect(aaddr(O_LOCKOUT_BASE), 32'd256, "AUTH_LOCKOUT_BASE after refused writes");
    env.rd_expect(aaddr(O_POLICY_LOCK), 32'd0, "AUTH_POLICY_LOCK after refused writes");
    // APB is never locked: the same registers answer without PSLVERR where mapped; a policy
    // write through APB takes effect.
    env.rd(A_ID, d);
    env.rd(A_DAP_CTRL, d);
    if (d[0] !== 1'b1) fail($sformatf("DAP_CTRL %08h: EN not 1", d));
    env.wr(A_FUN_SYNC_PERIOD, 32'd512);
    env.rd_expect(A_FUN_SYNC_PERIOD, 32'd512, "FUN_SYNC_PERIOD through APB while locked");
    env.wr(aaddr(O_MAX_FAIL), 32'd7);
    env.rd_expect(aaddr(O_MAX_FAIL), 32'd7, "AUTH_MAX_FAIL written through APB");
    env.wr(aaddr(O_MAX_FAIL), 32'd4);
    // DAP_CTRL.EN = 0 takes precedence: refused, not counted.
    env.wr(A_DAP_CTRL, 32'h0);
    jt.read(aaddr(O_STATUS), d, st);
    if (st != jtag_bfm::ST_ERROR) fail("read with DAP_CTRL.EN 0 not refused");
    csr_expect("refused with EN 0", 1, CAUSE_REFUSED, 0);
    jt.dpcsr(1'b1, csr);
    jt.read(A_FUN_SYNC_PERIOD, d, st);
    if (st != jtag_bfm::ST_ERROR) fail("read of frame 2 with DAP_CTRL.EN 0 not refused");
    csr_expect("frame 2 with EN 0", 1, CAUSE_REFUSED, 0);
    jt.dpcsr(1'b1, csr);
    env.rd_expect(aaddr(O_DENIED), 32'(r_denied), "AUTH_DENIED after EN-0 refusals");
    env.wr(A_DAP_ERR, 32'h7);
    env.wr(A_DAP_CTRL, 32'h1);
    // Strap low: effective level invasive, policy writes allowed through JTAG too.
    set_required(0);
    status(s, 1);
    if (s[S_REQUIRED] || s[1:0] !== 2'(L_LOCKED))
      fail($sformatf("AUTH_STATUS with the strap low %08h: REQUIRED 0 and LEVEL 0 expected", s));
    foreach (addrs[i]) if (!reserved(addrs[i])) expect_allowed(addrs[i], 0, 0, "read, strap low");
    jwrite(A_FUN_SYNC_PERIOD, 32'd256);
    jwrite(aaddr(O_MAX_FAIL), 32'd5);
    env.rd_expect(aaddr(O_MAX_FAIL), 32'd5, "AUTH_MAX_FAIL written through JTAG, strap low");
    env.wr(aaddr(O_MAX_FAIL), 32'd4);
    // Strap high again: locked again.
    set_required(1);
    expect_locked(A_FUN_SYNC_PERIOD, 0, "read after the strap rose again");
    expect_locked(aaddr(O_MAX_FAIL), 1, "policy write after the strap rose again");
    env.rd_expect(A_FUN_SYNC_PERIOD, 32'd256, "FUN_SYNC_PERIOD");
    report_auth();
    report();
  endtask
endclass

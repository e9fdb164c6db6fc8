// test_jtag_error: error answers of the debug-access port and their clear (doc/jtag.rst,
// Debug-access register, DPCSR, Register frame 9). A READ of an unmapped frame, a WRITE to an
// unmapped offset of frame 0 and a READ of an unmapped offset of a trace-domain frame and of
// frame 9 end with ERROR (PSLVERR): DPCSR shows STICKYERR with cause bus error, frame 9 shows
// DAP_ERR.BUSERR and DAP_ERR_ADDR with the write flag; while the sticky error is set every
// operation is discarded (a WRITE shifted then changes nothing); ERRCLR returns the status to OK
// and keeps the captured address. With DAP_CTRL.EN cleared through APB an operation is refused
// (cause refused, DAP_ERR.REFUSED, no access: a refused WRITE changes nothing, also one to
// DAP_CTRL). DAP_CTRL.LOCK set through APB freezes DAP_CTRL until the system reset, not the
// TAP resets. DAP_ERR is write-one-to-clear.
class test_jtag_error #(
  int RW = 2
) extends test_jtag_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // One operation expected to end with ERROR of the given cause, then the error clear.
  task expect_error(logic [2:0] op, logic [16:0] addr, logic [1:0] cause, string what);
    dpacc_cap_t cap;
    logic [7:0] csr;
    logic [31:0] w;
    w = jt.rand32();
    jt.issue(op, addr, w, cap);
    if (cap.status != jtag_bfm::ST_OK)
      fail($sformatf("%s: issue captured %s, expected OK", what, st_name(cap.status)));
    jt.result(cap);
    if (cap.status != jtag_bfm::ST_ERROR)
      fail($sformatf("%s: result %s, expected ERROR", what, st_name(cap.status)));
    csr_expect(what, 1, cause, 0);
    // Discarded while the sticky error is set: a WRITE of IRQ_ENABLE and a READ.
    jt.dpacc(jtag_bfm::OP_WRITE, A_IRQ_ENABLE, 32'h7, cap);
    if (cap.status != jtag_bfm::ST_ERROR)
      fail($sformatf("%s: capture with the sticky error set: %s", what, st_name(cap.status)));
    jt.dpacc(jtag_bfm::OP_READ, A_ID, 32'h0, cap);
    if (cap.status != jtag_bfm::ST_ERROR)
      fail($sformatf("%s: capture with the sticky error set: %s", what, st_name(cap.status)));
    env.rd_expect(A_IRQ_ENABLE, 0, "IRQ_ENABLE after a WRITE shifted with the sticky error set");
    // The frame-9 record of the failure.
    env.rd_expect(A_DAP_ERR, (cause == CAUSE_BUS) ? 32'h1 : 32'h2, {"DAP_ERR after ", what});
    env.rd_expect(A_DAP_ERR_ADDR, {(op == jtag_bfm::OP_WRITE), 14'h0, addr[16:2], 2'b00}, {
                  "DAP_ERR_ADDR after ", what});
    env.wr(A_DAP_ERR, 32'h3);
    env.rd_expect(A_DAP_ERR, 0, "DAP_ERR after writing ones");
    // ERRCLR: the scan that clears captures the error still set; then OK, address kept.
    jt.clear_error(csr);
    if (csr[jtag_bfm::CSR_STICKYERR] !== 1'b1)
      fail($sformatf("%s: DPCSR captured by the ERRCLR scan %08b", what, csr));
    csr_expect({"after ERRCLR, ", what}, 0, CAUSE_NONE, 0);
    jt.nop(cap);
    if (cap.status != jtag_bfm::ST_OK)
      fail($sformatf("%s: status after ERRCLR %s, expected OK", what, st_name(cap.status)));
  endtask

  virtual task run();
    logic [7:0] csr;
    dpacc_cap_t cap;
    // Unmapped frame, unmapped offsets (PSLVERR becomes the error status).
    expect_error(jtag_bfm::OP_READ, 17'h0C000, CAUSE_BUS, "READ of frame 12 (reserved)");
    expect_error(jtag_bfm::OP_WRITE, 17'h00100, CAUSE_BUS, "WRITE of frame 0 offset 0x100");
    expect_error(jtag_bfm::OP_READ, 17'h02100, CAUSE_BUS, "READ of frame 2 offset 0x100");
    expect_error(jtag_bfm::OP_READ, 17'h09010, CAUSE_BUS, "READ of frame 9 offset 0x010");
    expect_error(jtag_bfm::OP_WRITE, 17'h1F000, CAUSE_BUS, "WRITE of reserved frame 31");
    jread_expect(A_ID, ID_VALUE, "ID after the errors");
    // Refused: DAP_CTRL.EN cleared through APB.
    env.wr(A_DAP_CTRL, 0);
    expect_error(jtag_bfm::OP_READ, A_ID, CAUSE_REFUSED, "READ of ID with EN 0");
    expect_error(jtag_bfm::OP_WRITE, A_DAP_CTRL, CAUSE_REFUSED, "WRITE of DAP_CTRL with EN 0");
    env.rd_expect(A_DAP_CTRL, 0, "DAP_CTRL after a refused JTAG write");
    env.wr(A_DAP_CTRL, DAP_EN);
    jread_expect(A_ID, ID_VALUE, "ID with EN set again");
    // LOCK: DAP_CTRL frozen; the TAP resets do not clear it, the system reset does.
    env.wr(A_DAP_CTRL, DAP_EN | DAP_LOCK);
    env.rd_expect(A_DAP_CTRL, DAP_EN | DAP_LOCK, "DAP_CTRL with LOCK");
    env.wr(A_DAP_CTRL, 0);
    env.rd_expect(A_DAP_CTRL, DAP_EN | DAP_LOCK, "DAP_CTRL written 0 while locked");
    jwrite(A_DAP_CTRL, 0);
    env.rd_expect(A_DAP_CTRL, DAP_EN | DAP_LOCK, "DAP_CTRL written 0 through JTAG while locked");
    jt.trst_reset(4);
    jt.tms_reset();
    jread_expect(A_DAP_CTRL, DAP_EN | DAP_LOCK, "DAP_CTRL after TRST* and Test-Logic-Reset");
    env.reset_dut();
    env.rd_expect(A_DAP_CTRL, DAP_EN, "DAP_CTRL after the system reset");
    env.wr(A_DAP_CTRL, 0);
    env.rd_expect(A_DAP_CTRL, 0, "DAP_CTRL written 0 after the system reset");
    env.wr(A_DAP_CTRL, DAP_EN);
    // The sticky error and its cause are TCK-side state: Test-Logic-Reset clears them.
    jt.issue(jtag_bfm::OP_READ, 17'h0C000, 32'h0, cap);
    jt.result(cap);
    if (cap.status != jtag_bfm::ST_ERROR) fail("READ of reserved frame 12 did not end with ERROR");
    jt.tms_reset();
    csr_expect("after Test-Logic-Reset with the sticky error set", 0, CAUSE_NONE, 0);
    jt.nop(cap);
    if (cap.status != jtag_bfm::ST_OK) fail("status after Test-Logic-Reset is not OK");
    env.wr(A_DAP_ERR, 32'h3);
    jread_expect(A_ID, ID_VALUE, "ID at the end");
    report();
  endtask
endclass

// test_jtag_idcode: the IDCODE register and the TAP resets (doc/jtag.rst: Resets of the TCK
// domain, Instruction register, IDCODE). IDCODE is selected without an IR scan after the
// power-up TRST*, after a TRST* pulse with TCK running and with TCK stopped (TDO_OE low at once
// in Shift-DR), and after five TMS ones from each of the sixteen states with BYPASS loaded
// before. The two edges after TRST* rises keep the TAP in Test-Logic-Reset whatever TMS is.
// The system reset resets neither the instruction register nor a scan in progress. Every
// Capture-IR gives 00001, and TDO and TDO_OE are checked on every edge by the agent's model.
class test_jtag_idcode #(
  int RW = 2
) extends test_jtag_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    logic unused_tdo;
    jtag_bfm::scan_t dout;
    // Power-up: TRST* was low with the first reset; the IR holds IDCODE.
    jt.goto(jtag_tap_model::RTI);
    expect_idcode("after the power-up TRST*");
    // TRST* with TCK running, from BYPASS.
    set_ir(jtag_tap_model::IR_BYPASS);
    jt.trst_reset(4);
    expect_idcode("after TRST* with TCK running");
    // TRST* with TCK stopped, in Shift-DR: TDO_OE falls at once (checked in trst_reset).
    set_ir(5'b00110);
    jt.begin_op();
    jt.goto(jtag_tap_model::SHIFT_DR);
    #1;
    if (jt.vif.tdo_oe !== 1'b1) fail("TDO_OE low in Shift-DR");
    jt.trst_reset(0);
    jt.end_op();
    expect_idcode("after TRST* with TCK stopped");
    // The first two edges after TRST* rises reset the TAP whatever TMS is; a TAP that
    // followed TMS there would be in Capture-DR after the third edge, not in Run-Test/Idle.
    set_ir(jtag_tap_model::IR_BYPASS);
    jt.begin_op();
    jt.vif.trst_n = 1'b0;
    jt.tap.trst_assert();
    jt.cycle(1'b1, 1'b0, unused_tdo);
    jt.vif.trst_n = 1'b1;
    jt.cycle(1'b0, 1'b0, unused_tdo);
    jt.cycle(1'b1, 1'b0, unused_tdo);
    jt.cycle(1'b0, 1'b0, unused_tdo);
    if (jt.state() != jtag_tap_model::RTI) fail("model not in Run-Test/Idle after TRST*");
    jt.end_op();
    expect_idcode("after TRST* with TMS 0 then 1 on its two synchronizing edges");
    // Five TMS ones from every state reach Test-Logic-Reset and select IDCODE.
    for (int s = 0; s < jtag_tap_model::NUM_STATES; s++) begin
      jtag_tap_model::state_e st;
      st = jtag_tap_model::state_e'(s);
      set_ir(jtag_tap_model::IR_BYPASS);
      jt.begin_op();
      jt.goto(st);
      jt.tms_reset();
      jt.end_op();
      jt.goto(jtag_tap_model::RTI);
      expect_idcode($sformatf("after five TMS ones from %s", st.name()));
    end
    // Test-Logic-Reset held for a while (TCK free-running there), then IDCODE.
    jt.goto(jtag_tap_model::TLR);
    jt.idle(20);
    expect_idcode("after Test-Logic-Reset held");
    // The system reset does not reset the TAP: BYPASS stays selected.
    set_ir(jtag_tap_model::IR_BYPASS);
    env.reset_dut();
    jt.scan_dr('0, 8, dout);
    if (dout[7:0] !== 8'h00)
      fail($sformatf("BYPASS after a system reset shifted out %02h", dout[7:0]));
    jt.scan_dr(jtag_bfm::scan_t'(8'hA5), 9, dout);
    if (dout[8:0] !== {8'hA5, 1'b0})
      fail($sformatf("BYPASS after a system reset: %03h, expected %03h", dout[8:0], {8'hA5, 1'b0}));
    // A system reset during an IDCODE scan leaves the scan intact.
    jt.tms_reset();
    jt.goto(jtag_tap_model::RTI);
    fork
      expect_idcode("with a system reset during the scan");
      begin
        env.wait_sys(100 + (jt.rand32() % 200));
        env.reset_dut();
      end
    join
    report();
  endtask
endclass

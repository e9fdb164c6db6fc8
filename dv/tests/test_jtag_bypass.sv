// test_jtag_bypass: BYPASS and every instruction code without a data register of its own
// (doc/jtag.rst, Instruction register): each of the 29 codes other than IDCODE, DPCSR and
// DPACC selects the one-bit bypass register, which captures 0 and delays TDI by one TCK
// cycle; random patterns of 1 to 100 bits, some shifted through Pause-DR. An IR scan longer
// than five bits returns the captured 00001 and then the first bits shifted in, and the last
// five bits shifted stay in the instruction register.
class test_jtag_bypass #(
  int RW = 2
) extends test_jtag_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task check_bypass(logic [4:0] code, int unsigned len, int unsigned pause_at);
    jtag_bfm::scan_t din;
    jtag_bfm::scan_t dout;
    for (int i = 0; i < jtag_bfm::MAX_SCAN; i += 32) din[i+:32] = jt.rand32();
    jt.scan_dr(din, len, dout, jtag_tap_model::RTI, pause_at, 1 + jt.rand32() % 4);
    if (dout[0] !== 1'b0) fail($sformatf("IR %05b: bypass register captured %b", code, dout[0]));
    for (int unsigned i = 1; i < len; i++)
      if (dout[i] !== din[i-1])
        fail($sformatf(
             "IR %05b: bit %0d of %0d out %b, shifted in %b one bit earlier",
             code,
             i,
             len,
             dout[i],
             din[i-1]
             ));
  endtask

  virtual task run();
    jtag_bfm::scan_t din;
    jtag_bfm::scan_t dout;
    int unsigned n_codes;
    n_codes = 0;
    for (int c = 0; c < 32; c++) begin
      logic [4:0] code;
      code = 5'(c);
      if (code == jtag_tap_model::IR_IDCODE || code == jtag_tap_model::IR_DPCSR ||
          code == jtag_tap_model::IR_DPACC)
        continue;
      set_ir(code);
      check_bypass(code, 1 + jt.rand32() % 100, 0);
      check_bypass(code, 40, 1 + jt.rand32() % 38);
      n_codes++;
    end
    // A 12-bit IR scan ending with BYPASS in the last five bits.
    din = '0;
    din[6:0] = 7'(jt.rand32());
    din[11:7] = jtag_tap_model::IR_BYPASS;
    jt.scan_ir(din, 12, dout);
    if (dout[11:0] !== {din[6:0], jtag_tap_model::IR_CAPTURE})
      fail($sformatf(
           "12-bit IR scan returned %03h, expected %03h",
           dout[11:0],
           {
             din[6:0], jtag_tap_model::IR_CAPTURE
           }
           ));
    check_bypass(jtag_tap_model::IR_BYPASS, 16, 0);
    // IDCODE again after the bypass codes.
    set_ir(jtag_tap_model::IR_IDCODE);
    expect_idcode("after the bypass codes");
    $display("FIGURE jtag_bypass_codes %0d", n_codes);
    if (n_codes != 29) fail($sformatf("%0d bypass codes tried, expected 29", n_codes));
    report();
  endtask
endclass

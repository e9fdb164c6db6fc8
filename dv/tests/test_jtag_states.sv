// test_jtag_states: every one of the sixteen TAP states and all 32 arcs (state, TMS) reached
// by a random TMS walk, with the agent's model checking TDO_OE on every edge (high exactly in
// Shift-DR and Shift-IR, from the falling edge after entering until the falling edge after
// leaving) and TDO (0 outside the shift states; the IDCODE, bypass and instruction shift
// registers inside them). TDI is random in Shift-DR and 0 in Shift-IR, so the instruction
// register only takes IDCODE or 00000 (BYPASS) and the walk issues no debug-access operation.
// The walk ends in Run-Test/Idle and IDCODE is read back. The covergroup of the model
// samples every arc; the test also counts them and fails on a state or arc not reached.
class test_jtag_states #(
  int RW = 2
) extends test_jtag_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n_edges;
    int unsigned n_shift;
    logic        unused_tdo;
    n_edges = arg_int("EDGES", 3000);
    n_shift = 0;
    jt.goto(jtag_tap_model::RTI);
    jt.begin_op();
    for (int unsigned i = 0; i < n_edges; i++) begin
      bit tms;
      bit tdi;
      // TMS 1 with probability 1/2, less in the shift and pause states so that scans are
      // longer than a bit or two.
      if (jtag_tap_model::is_stable(jt.state()) && jt.state() != jtag_tap_model::TLR)
        tms = (jt.rand32() % 4) == 0;
      else tms = jt.rand32() % 2;
      tdi = (jt.state() == jtag_tap_model::SHIFT_DR) ? jt.rand32() % 2 : 1'b0;
      if (jtag_tap_model::is_shift(jt.state())) n_shift++;
      jt.cycle(tms, tdi, unused_tdo);
    end
    jt.goto(jtag_tap_model::RTI);
    jt.end_op();
    if (jt.tap.ir != jtag_tap_model::IR_IDCODE) set_ir(jtag_tap_model::IR_IDCODE);
    expect_idcode("after the walk");
    for (int s = 0; s < jtag_tap_model::NUM_STATES; s++) begin
      jtag_tap_model::state_e st;
      st = jtag_tap_model::state_e'(s);
      $display("jtag: %-9s %6d edges (TMS 0: %6d, TMS 1: %6d)", st.name(), jt.tap.state_hits[s],
               jt.tap.arc_hits[s][0], jt.tap.arc_hits[s][1]);
    end
    $display("FIGURE jtag_tap_states_missed %0d", jt.tap.states_missed());
    $display("FIGURE jtag_tap_arcs_missed %0d", jt.tap.arcs_missed());
    $display("FIGURE jtag_tap_shift_edges %0d", n_shift);
    if (jt.tap.states_missed() != 0 || jt.tap.arcs_missed() != 0)
      fail($sformatf(
           "%0d states and %0d arcs not reached", jt.tap.states_missed(), jt.tap.arcs_missed()));
    report();
  endtask
endclass

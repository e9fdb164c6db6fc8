// test_ctm_order: order of run-control commands on one core (doc/ctm.rst, Command queue and
// the state table of idl_runctl): a halt that arrives while a resume is open waits for the
// resume to complete; a resume that arrives while a halt is open waits for the core to halt;
// a later resume or step replaces an earlier one not yet acted on; a halt written after a
// pending resume cancels it; a halt while a step is open ends the step (step done, not
// halted); back-to-back commands while the crossing is busy are delivered in order. The open
// handshake is held by stalling the core model; while held, the later command must not
// reach the pins. Per case the sequence of handshakes the core model answered, its final
// state, RC_STATUS and RC_EVENT are checked. Each case runs on every core in turn, with
// background retirement.
class test_ctm_order #(
  int RW = 2
) extends test_ctm_base #(RW);
  int unsigned hs0[4];

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task wait_pin(int c, bit halt, string where);
    int unsigned guard = 0;
    while ((halt ? env.rc[c].vif.halt_req : env.rc[c].vif.resume_req) !== 1'b1) begin
      env.wait_sys(1);
      if (++guard > 400) env.fail({where, ": request not at the pins"});
    end
  endtask

  // The later command is held while the first handshake stays open.
  task hold_check(int c, bit halt_open, string where);
    env.wait_sys(40);
    if (halt_open ? env.rc[c].vif.resume_req === 1'b1 : env.rc[c].vif.halt_req === 1'b1)
      env.fail({where, ": the later command reached the pins while the first was open"});
    if (env.rc[c].vif.step === 1'b1 && halt_open)
      env.fail({where, ": step at the pins while the halt was open"});
  endtask

  task expect_case(int c, string kinds, bit halted, logic [2:0] ev, string where);
    string got = "";
    logic [31:0] st;
    for (int n = int'(hs0[c]); n < env.rc[c].hs_q.size(); n++) begin
      case (env.rc[c].hs_q[n].kind)
        rc_core_model#(RW)::HS_HALT: got = {got, "H"};
        rc_core_model#(RW)::HS_SELF_HALT: got = {got, "B"};
        rc_core_model#(RW)::HS_RESUME: got = {got, "R"};
        default: got = {got, "S"};
      endcase
    end
    $display("%s: handshakes %s", where, got);
    if (got != kinds) env.fail($sformatf("%s: handshakes %s, expected %s", where, got, kinds));
    if (env.rc[c].is_halted() != halted)
      env.fail($sformatf("%s: core %s", where, halted ? "running" : "halted"));
    crd(rc_ofs(c, O_RC_STATUS), st);
    if ({st[11:8], st[5:0]} != (halted ? 10'h001 : 10'h002))
      env.fail($sformatf("%s: RC_STATUS %03h", where, st[11:0]));
    crd(rc_ofs(c, O_RC_EVENT), st);
    if (st[2:0] != ev) env.fail($sformatf("%s: RC_EVENT %01h, expected %01h", where, st[2:0], ev));
    clear_status();
  endtask

  function void mark_hs(int c);
    mark();
    hs0[c] = env.rc[c].hs_q.size();
  endfunction

  task run_core(int c);
    string w;
    // A: halt while a resume is open.
    w = $sformatf("core %0d: halt while a resume is open", c);
    set_states(4'(1 << c), w);
    mark_hs(c);
    env.rc[c].stall = 1;
    rc_cmd(c, CMD_RESUME);
    wait_pin(c, 0, w);
    rc_cmd(c, CMD_HALT);
    hold_check(c, 0, w);
    env.rc[c].stall = 0;
    settle(w);
    expect_case(c, "RH", 1, 3'b101, w);
    // B: resume while a halt is open.
    w = $sformatf("core %0d: resume while a halt is open", c);
    set_states(4'h0, w);
    mark_hs(c);
    env.rc[c].stall = 1;
    rc_cmd(c, CMD_HALT);
    wait_pin(c, 1, w);
    rc_cmd(c, CMD_RESUME);
    hold_check(c, 1, w);
    env.rc[c].stall = 0;
    settle(w);
    expect_case(c, "HR", 0, 3'b101, w);
    // C: a step replaces a resume not yet acted on.
    w = $sformatf("core %0d: step after resume while a halt is open", c);
    mark_hs(c);
    env.rc[c].stall = 1;
    rc_cmd(c, CMD_HALT);
    wait_pin(c, 1, w);
    rc_cmd(c, CMD_RESUME);
    rc_cmd(c, CMD_STEP);
    hold_check(c, 1, w);
    env.rc[c].stall = 0;
    settle(w);
    expect_case(c, "HS", 1, 3'b111, w);
    // D: a halt cancels a resume not yet acted on.
    w = $sformatf("core %0d: halt after resume while a halt is open", c);
    set_states(4'h0, w);
    mark_hs(c);
    env.rc[c].stall = 1;
    rc_cmd(c, CMD_HALT);
    wait_pin(c, 1, w);
    rc_cmd(c, CMD_RESUME);
    rc_cmd(c, CMD_HALT);
    hold_check(c, 1, w);
    env.rc[c].stall = 0;
    settle(w);
    expect_case(c, "H", 1, 3'b001, w);
    // E: a halt while a step is open ends the step (a core that treats step as a hint).
    w = $sformatf("core %0d: halt while a step is open", c);
    mark_hs(c);
    env.rc[c].step_hint = 1;
    env.rc[c].stall = 1;
    rc_cmd(c, CMD_STEP);
    wait_pin(c, 0, w);
    rc_cmd(c, CMD_HALT);
    hold_check(c, 0, w);
    env.rc[c].stall = 0;
    settle(w);
    env.rc[c].step_hint = 0;
    expect_case(c, "SH", 1, 3'b110, w);
    // F: back-to-back commands while the crossing is busy: delivered in order.
    w = $sformatf("core %0d: halt then resume back to back", c);
    set_states(4'h0, w);
    mark_hs(c);
    rc_cmd(c, CMD_HALT);
    rc_cmd(c, CMD_RESUME);
    settle(w);
    expect_case(c, "HR", 0, 3'b101, w);
  endtask

  virtual task body();
    for (int i = 0; i < env.num_cores; i++) begin
      env.rc[i].halt_dly_max = 3;
      env.rc[i].resume_dly_max = 3;
      env.rc[i].gap_max = 1;
    end
    start_bg();
    clear_matrix();
    clear_status();
    for (int c = 0; c < env.num_cores; c++) run_core(c);
  endtask
endclass

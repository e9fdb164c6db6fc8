// test_ctm_step: single step on each core (doc/ctm.rst, Run control of one core: Step, Step
// counting; Halt and resume groups: a step is never extended to a group). Each core retires
// random streams in the background (a trap at 30 % of the generator's steps); every fourth
// step's event is made a trap slot in the held stream, so that step retires no instruction.
// Per core, +STEPS steps from the halted state by RC_CMD_i.STEP: the first half on a core
// that stops by itself after one event (the core model retires exactly one event in slot 0,
// then halts after 0 to 3 cycles), the second half on a core that treats rc_step_o as a hint
// and stops only on the block's halt request (it retires meanwhile, so STEP_RET may be 2 or
// 3). Meanwhile the core is in a halt group with every other core, and channel 0 maps the
// core-halted input of the stepped core to halt the others and to the interrupt: the halt
// that ends a step must fire nothing. Checks after each step: the core halted again, one
// step answered, exactly one event retired on the self-stopping core; RC_STATUS.STEP_RET
// equal to the model's count of non-trap slots in the step (saturated at 3), HALTED set,
// STEP_OPEN and BUSY clear; RC_EVENT resumed and step done set, halted clear; no other core
// halted, CTM_CH_STATUS 0. A step written to a running core is ignored (no handshake, no
// event). +STEPS=<n> (default 8)
class test_ctm_step #(
  int RW = 2
) extends test_ctm_base #(RW);
  int unsigned n_ret[4];  // steps per STEP_RET value
  int unsigned n_trap;    // steps made to retire a trap slot

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Makes the next event the halted core c will retire a trap slot (its retire_bfm is held
  // with events left): the step then retires no instruction. Returns 0 when the core is
  // between stream chunks.
  function bit trap_next(int c);
    int unsigned n = env.rt[c].n_driven;
    if (!bg_busy[c] || n >= env.rt[c].events.size()) return 0;
    env.rt[c].events[n].itype = idl_pkg::ITYPE_EXC;
    env.rt[c].events[n].cause = 8'd2;
    return 1;
  endfunction

  task one_step(int c, string where);
    logic [31:0] st;
    logic [31:0] ev;
    int unsigned polls;
    int unsigned exp_ret;
    if (!env.rc[c].is_halted()) env.fail({where, ": core not halted before the step"});
    mark();
    rc_cmd(c, CMD_STEP);
    polls = 0;
    do begin
      env.wait_sys(8);
      crd(rc_ofs(c, O_RC_STATUS), st);
      if (++polls > 500) begin
        dump_rc();
        env.fail({where, ": the step did not end"});
      end
    end while (!(st[ST_HALTED] && !st[ST_STEP_OPEN] && !st[ST_BUSY]));
    settle(where);
    crd(rc_ofs(c, O_RC_STATUS), st);
    exp_ret = (env.rc[c].step_slots > 3) ? 3 : env.rc[c].step_slots;
    $display("%s: %0d events (%0d not trap slots) retired, RC_STATUS %03h", where,
             env.rc[c].step_events, env.rc[c].step_slots, st[11:0]);
    if (env.rc[c].n_steps != steps0[c] + 1)
      env.fail($sformatf("%s: %0d steps answered", where, env.rc[c].n_steps - steps0[c]));
    if (!env.rc[c].is_halted()) env.fail({where, ": core not halted after the step"});
    if (!env.rc[c].step_hint && env.rc[c].step_events != 1)
      env.fail($sformatf("%s: %0d events retired in the step", where, env.rc[c].step_events));
    if (st[7:6] != 2'(exp_ret))
      env.fail($sformatf("%s: STEP_RET %0d, expected %0d", where, st[7:6], exp_ret));
    if ({st[11:8], st[5:0]} != 10'h001)
      env.fail($sformatf("%s: RC_STATUS %03h, expected halted and idle", where, st[11:0]));
    n_ret[exp_ret]++;
    ccov.sample_step(exp_ret, env.rc[c].step_hint);
    crd(rc_ofs(c, O_RC_EVENT), ev);
    if (ev[2:0] != 3'b110)
      env.fail($sformatf("%s: RC_EVENT %01h, expected resumed and step done", where, ev[2:0]));
    cwr(rc_ofs(c, O_RC_EVENT), 32'h7);
    for (int i = 0; i < env.num_cores; i++) begin
      if (i == c) continue;
      if (env.rc[i].is_halted() || env.rc[i].n_halts != halts0[i])
        env.fail($sformatf("%s: core %0d halted by the end of the step", where, i));
    end
    crd(O_CH_STATUS, ev);
    if (ev[3:0] != 0) env.fail($sformatf("%s: CTM_CH_STATUS %01h after a step", where, ev));
    crd(O_INT_STATUS, ev);
    if (ev[3:0] != 0) env.fail($sformatf("%s: CTM_INT_STATUS %01h after a step", where, ev));
  endtask

  // A step written to a running core changes nothing.
  task step_running(int c);
    logic [31:0] st;
    string where = $sformatf("core %0d running", c);
    mark();
    rc_cmd(c, CMD_STEP);
    settle(where);
    if (env.rc[c].is_halted() || env.rc[c].n_steps != steps0[c] ||
        env.rc[c].n_resumes != resumes0[c] || env.rc[c].n_halts != halts0[c])
      env.fail({where, ": a step changed a running core"});
    crd(rc_ofs(c, O_RC_EVENT), st);
    if (st[2:0] != 0) env.fail($sformatf("%s: RC_EVENT %01h", where, st[2:0]));
  endtask

  virtual task body();
    int unsigned steps = arg_int("STEPS", 8);
    bg_trap_pct = 30;
    start_bg();
    clear_matrix();
    clear_status();
    for (int c = 0; c < env.num_cores; c++) begin
      step_running(c);
      set_states(4'(1 << c), $sformatf("core %0d halted", c));
      // Every core in halt group 1; the stepped core's halted input halts all, interrupt.
      for (int i = 0; i < env.num_cores; i++) set_grp(i, 1, 2'd1, 0, 0);
      set_in(0, 32'(1) << (EVT_HALT0 + c));
      set_out(0, 10'(cores() | (1 << OUT_IRQ)));
      set_gate(4'h1);
      for (int s = 0; s < int'(steps); s++) begin
        env.rc[c].step_hint = (s >= int'(steps) / 2);
        env.rc[c].step_dly_max = 3;
        env.rc[c].resume_dly_max = s % 4;
        env.rc[c].halt_dly_max = 2 * (s % 4);
        env.rc[c].gap_max = s % 3;
        // Every fourth step retires a trap slot (STEP_RET 0).
        if (s % 4 == 1 && trap_next(c)) n_trap++;
        one_step(
          c, $sformatf(
          "core %0d step %0d (%s)", c, s, env.rc[c].step_hint ? "step as a hint" : "stops by itself"
          ));
      end
      env.rc[c].step_hint = 0;
      set_states(4'h0, $sformatf("core %0d resumed", c));
    end
    $display("ctm_step: STEP_RET 0: %0d, 1: %0d, 2: %0d, 3: %0d", n_ret[0], n_ret[1], n_ret[2],
             n_ret[3]);
    if (n_ret[1] == 0) env.fail("no step with STEP_RET 1");
    if (n_trap == 0 || n_ret[0] == 0) env.fail("no step that retired only a trap slot");
  endtask
endclass

// test_ctm_stepret: the STEP_RET cases of doc/ctm.rst (Run control of one core, Step counting)
// that test_ctm_step's random steps do not reach, each on every core, from HALTED by
// RC_CMD_i.STEP, with no background retirement (each core's stream is set for the case):
// * a core that treats rc_step_o as a hint, with nothing to retire: the step runs, no
//   instruction retires, so the block raises no halt request; an RC_CMD_i.HALT then ends the
//   step (any halt while the step flag is set ends it): STEP_RET 0, step done;
// * a hint-only core with exactly one instruction to retire: the block requests the halt after
//   it and nothing more retires in the halt latency: STEP_RET 1, step done;
// * (RETIRE_WIDTH 2) a core that stops by itself and retires two instructions in the one cycle
//   of its step (two slots in one cycle): STEP_RET 2, step done.
// Checks after each step: the core halted again, one step answered by the core model,
// RC_STATUS.STEP_RET equal to the model's count of non-trap slots in the step (saturated at
// 3) and equal to the case's value, HALTED set, STEP_OPEN and BUSY clear; RC_EVENT resumed and
// step done, not halted. Each step is sampled in test_ctm_cov's cg_step.
class test_ctm_stepret #(
  int RW = 2
) extends test_ctm_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Core c's stream: n sequential instructions, driven from the step on (the core is halted,
  // so its retire_bfm holds them).
  task load(int c, int unsigned n);
    env.rt[c].clear();
    for (int unsigned i = 0; i < n; i++)
      env.rt[c].push(64'h0000_0000_8000_0000 + 64'(4 * i) + 64'(c) * 64'h10_0000,
                     idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, '0);
    env.rt[c].bubble_pct = 0;
    env.rt[c].fill_pct = 100;
    fork
      env.rt[c].run();
    join_none
  endtask

  task one_step(int c, int unsigned want, bit hint, int unsigned width, string where);
    logic [31:0] st;
    logic [31:0] ev;
    int unsigned polls;
    int unsigned exp_ret;
    set_states(4'(1 << c), {where, ": halted"});
    env.rc[c].step_hint = hint;
    env.rt[c].pass_width = width;
    load(c, (want == 0) ? 0 : want);
    env.wait_sys(4);
    mark();
    cwr(rc_ofs(c, O_RC_EVENT), 32'h7);
    rc_cmd(c, CMD_STEP);
    if (want == 0) begin
      // Running with the step flag set and nothing retired: no halt request.
      wait (env.rc[c].state == rc_core_model#(RW)::RC_STEPPING);
      env.wait_sys(200);
      if (env.rc[c].vif.halt_req === 1'b1)
        env.fail({where, ": a halt request with nothing retired in the step"});
      crd(rc_ofs(c, O_RC_STATUS), st);
      if (!st[ST_STEP_OPEN] || st[ST_HALTED])
        env.fail($sformatf("%s: RC_STATUS %03h: the step is not open", where, st[11:0]));
      rc_cmd(c, CMD_HALT);
    end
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
    if (exp_ret != want)
      env.fail(
        $sformatf(
        "%s: the core model retired %0d in the step, the case needs %0d", where, exp_ret, want));
    if (st[7:6] != 2'(exp_ret))
      env.fail($sformatf("%s: STEP_RET %0d, expected %0d", where, st[7:6], exp_ret));
    if ({st[11:8], st[5:0]} != 10'h001)
      env.fail($sformatf("%s: RC_STATUS %03h, expected halted and idle", where, st[11:0]));
    crd(rc_ofs(c, O_RC_EVENT), ev);
    if (ev[2:0] != 3'b110)
      env.fail($sformatf("%s: RC_EVENT %01h, expected resumed and step done", where, ev[2:0]));
    cwr(rc_ofs(c, O_RC_EVENT), 32'h7);
    ccov.sample_step(exp_ret, hint);
    env.rc[c].step_hint = 0;
    env.rt[c].pass_width = 1;
    set_states(4'h0, {where, ": resumed"});
  endtask

  virtual task body();
    clear_matrix();
    clear_status();
    for (int c = 0; c < env.num_cores; c++) begin
      one_step(c, 0, 1, 1, $sformatf("core %0d: hint, nothing retired, halted by RC_CMD", c));
      one_step(c, 1, 1, 1, $sformatf("core %0d: hint, one instruction", c));
      if (RW > 1) one_step(c, 2, 0, 2, $sformatf("core %0d: stops by itself, two slots", c));
    end
  endtask
endclass

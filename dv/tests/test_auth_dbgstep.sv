// test_auth_dbgstep: the invasive debug enable falling during a single step (doc/auth.rst,
// Invasive debug disabled: run control; doc/ctm.rst, Run control of one core: Step, Step
// counting), auth_required_i = 0, with the core models and background retirement on every
// core. On each core in turn, from HALTED, RC_CMD_i.STEP, then the pin falls:
// 1. while the step's resume handshake is open, on a core that stops by itself (the model
//    answers the resume 300 core cycles late, then retires its one event and halts by itself
//    8 cycles later): the open resume completes; in RUN with the step flag set and the enable
//    low the step is abandoned, so the core's own halt is a plain halt: RC_EVENT resumed and
//    halted, not step done; RC_STATUS HALTED, STEP_OPEN and BUSY clear; no halt request raised;
// 2. while the step's resume handshake is open, on a core that treats rc_step_o as a hint (it
//    runs and retires until a halt request): the resume completes, the step is abandoned and
//    no halt request is raised although the core retires: the core keeps running; RC_EVENT
//    resumed only; RC_STATUS RUNNING, STEP_OPEN and BUSY clear; after the enable returns
//    nothing pending is sent (still running), and an RC_CMD halt halts it;
// 3. while the block's own halt request of the step is open (a hint core that retired; the
//    model answers the halt 300 core cycles late): the open halt completes and is released;
//    the step ends as a step: RC_EVENT resumed and step done, RC_STATUS HALTED, STEP_OPEN and
//    BUSY clear.
// The enable returns after each case; the states are restored by RC_CMD.
class test_auth_dbgstep #(
  int RW = 2
) extends test_ctm_base #(RW);
  virtual auth_soc_if aif;
  auth_cov            acov;
  int unsigned        n_halt_rise[4];  // rises of rc_halt_req_o while counted
  bit                 counting[4];

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    acov = new();
  endfunction

  function void connect_auth(virtual auth_soc_if v);
    aif = v;
  endfunction

  task pin_mon(int i);
    logic h0;
    h0 = 1'b0;
    forever begin
      @(posedge env.rc[i].vif.clk);
      if (counting[i] && env.rc[i].vif.halt_req === 1'b1 && !h0) n_halt_rise[i]++;
      h0 = (env.rc[i].vif.halt_req === 1'b1);
    end
  endtask

  task set_dbgen(bit v);
    aif.dbgen <= v;
    env.wait_sys(20);  // every domain's synchronizer (3 edges of the slowest clock)
  endtask

  // RC_STATUS and RC_EVENT of core c against the expectation; clears RC_EVENT.
  task expect_rc(int c, bit halted, bit [2:0] ev, string where);
    logic [31:0] st;
    logic [31:0] e;
    crd(rc_ofs(c, O_RC_STATUS), st);
    if (st[ST_HALTED] !== halted || st[ST_RUNNING] !== !halted || st[ST_STEP_OPEN] ||
        st[ST_BUSY] || st[ST_HALT_OPEN] || st[ST_RESUME_OPEN])
      env.fail(
        $sformatf(
        "%s: RC_STATUS %03h, expected %s and idle", where, st[11:0], halted ? "HALTED" : "RUNNING"
        ));
    crd(rc_ofs(c, O_RC_EVENT), e);
    if (e[2:0] !== ev)
      env.fail(
        $sformatf(
        "%s: RC_EVENT %03b, expected %03b (bit 0 halted, 1 step done, 2 resumed)", where, e[2:0], ev
        ));
    cwr(rc_ofs(c, O_RC_EVENT), 32'h7);
    if (env.rc[c].is_halted() != halted)
      env.fail($sformatf(
               "%s: the core model is %s", where, env.rc[c].is_halted() ? "halted" : "running"));
  endtask

  // Case 1 or 2: the pin falls while the step's resume is open.
  task step_resume_open(int c, bit hint);
    string where;
    where = $sformatf(
      "core %0d, %s, enable low in the step's resume",
      c,
      hint ? "step as a hint" : "stops by itself"
    );
    set_states(4'(1 << c), {where, ": halted"});
    env.rc[c].step_hint = hint;
    env.rc[c].resume_dly_min = 300;
    env.rc[c].resume_dly_max = 300;
    env.rc[c].step_dly_min = 8;
    env.rc[c].step_dly_max = 8;
    cwr(rc_ofs(c, O_RC_EVENT), 32'h7);
    rc_cmd(c, CMD_STEP);
    wait (env.rc[c].vif.resume_req === 1'b1);
    set_dbgen(0);
    counting[c] = 1;
    acov.sample_gate(auth_cov::GATE_INV_STEP_RESUME);
    if (hint) acov.sample_gate(auth_cov::GATE_INV_STEP_RUN);
    // The open resume completes: the model runs its step (until its own halt, or as a hint
    // until a halt request).
    wait (env.rc[c].state == rc_core_model#(RW)::RC_STEPPING);
    if (!hint) env.rc[c].wait_halted();
    env.wait_sys(400);
    if (hint && env.rc[c].step_events == 0)
      env.fail({where, ": the core retired nothing while running: nothing tested"});
    expect_rc(c, !hint, hint ? 3'b100 : 3'b101, where);
    counting[c] = 0;
    if (n_halt_rise[c] != 0)
      env.fail($sformatf("%s: %0d halt requests raised with the enable low", where, n_halt_rise[c]
               ));
    set_dbgen(1);
    env.wait_sys(300);
    expect_rc(c, !hint, 3'b000, {where, ": enable back, nothing pending sent"});
    env.rc[c].step_hint = 0;
    env.rc[c].resume_dly_min = 0;
    env.rc[c].resume_dly_max = 4;
    env.rc[c].step_dly_min = 0;
    env.rc[c].step_dly_max = 3;
    if (hint) begin
      rc_cmd(c, CMD_HALT);
      env.rc[c].wait_halted();
      settle({where, ": halt after the enable returned"});
    end
    set_states(4'h0, {where, ": resumed"});
  endtask

  // Case 3: the pin falls while the step's own halt request is open.
  task step_halt_open(int c);
    string where;
    where = $sformatf("core %0d, enable low in the step's halt handshake", c);
    set_states(4'(1 << c), {where, ": halted"});
    env.rc[c].step_hint = 1;
    env.rc[c].halt_dly_min = 300;
    env.rc[c].halt_dly_max = 300;
    cwr(rc_ofs(c, O_RC_EVENT), 32'h7);
    rc_cmd(c, CMD_STEP);
    wait (env.rc[c].vif.halt_req === 1'b1);
    set_dbgen(0);
    acov.sample_gate(auth_cov::GATE_INV_STEP_HALT);
    if (env.rc[c].vif.halt_req !== 1'b1) env.fail({where, ": the open halt request was withdrawn"});
    env.rc[c].wait_halted();
    env.wait_sys(100);
    if (env.rc[c].vif.halt_req !== 1'b0) env.fail({where, ": halt request not released"});
    expect_rc(c, 1, 3'b110, where);
    set_dbgen(1);
    env.rc[c].step_hint = 0;
    env.rc[c].halt_dly_min = 0;
    env.rc[c].halt_dly_max = 4;
    set_states(4'h0, {where, ": resumed"});
  endtask

  task run();
    for (int i = 0; i < env.num_cores; i++) begin
      automatic int ii = i;
      fork
        pin_mon(ii);
      join_none
    end
    start_bg();
    clear_matrix();
    clear_status();
    for (int c = 0; c < env.num_cores; c++) begin
      step_resume_open(c, 0);
      step_resume_open(c, 1);
      step_halt_open(c);
    end
    $display("auth_dbgstep: %0d cores, the enable fell in each phase of a step", env.num_cores);
  endtask
endclass

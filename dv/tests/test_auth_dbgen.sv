// test_auth_dbgen: the invasive debug enable at the top level (doc/auth.rst, Invasive debug
// disabled), auth_required_i = 0, with the cross-trigger tests' helpers and the core models.
// 1. Enable high: a halt and a resume through RC_CMD work (reference behaviour).
// 2. Enable low: RC_CMD halt, resume and step to every core are answered OKAY and nothing
//    reaches a core (no rise of rc_halt_req_o, rc_resume_req_o or rc_step_o on any core, no
//    handshake counted by the core models); a software pulse on a channel routed to every
//    core's halt output halts no core but still sets CTM_CH_STATUS and the interrupt; a core
//    that halts by itself stays halted, its group is not halted, and RC_CMD resume does not
//    resume it.
// 3. Enable high again: nothing requested while it was low is sent; a resume resumes.
// 4. An open halt handshake when the enable falls (the core model answers late) completes:
//    the request stays until the core halts and is then released; the core stays halted while
//    the enable is low.
class test_auth_dbgen #(
  int RW = 2
) extends test_ctm_base #(RW);
  virtual auth_soc_if aif;
  auth_cov            acov;
  int unsigned        n_rise[4];  // rises of halt_req, resume_req or step while counted
  bit                 counting;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    acov = new();
  endfunction

  function void connect_auth(virtual auth_soc_if v);
    aif = v;
  endfunction

  task pin_mon(int i);
    logic h0;
    logic r0;
    logic s0;
    h0 = 1'b0;
    r0 = 1'b0;
    s0 = 1'b0;
    forever begin
      @(posedge env.rc[i].vif.clk);
      if (counting && ((env.rc[i].vif.halt_req && !h0) || (env.rc[i].vif.resume_req && !r0) ||
                       (env.rc[i].vif.step && !s0)))
        n_rise[i]++;
      h0 = env.rc[i].vif.halt_req;
      r0 = env.rc[i].vif.resume_req;
      s0 = env.rc[i].vif.step;
    end
  endtask

  task set_dbgen(bit v);
    aif.dbgen <= v;
    // the slowest domain sees it after 3 edges of its clock; 20 system cycles cover every one
    env.wait_sys(20);
  endtask

  task expect_states(bit [3:0] h, string where);
    for (int i = 0; i < env.num_cores; i++)
      if (env.rc[i].is_halted() != h[i])
        env.fail($sformatf(
                 "%s: core %0d %s, expected %s",
                 where,
                 i,
                 env.rc[i].is_halted() ? "halted" : "running",
                 h[i] ? "halted" : "running"
                 ));
  endtask

  task run();
    logic [31:0] d;
    bit [3:0]    all;
    int unsigned h0[4];
    int unsigned r0[4];
    all = cores();
    for (int i = 0; i < env.num_cores; i++) begin
      automatic int ii = i;
      fork
        pin_mon(ii);
      join_none
    end
    clear_matrix();
    clear_status();
    // 1. Enable high.
    rc_cmd(0, CMD_HALT);
    env.rc[0].wait_halted();
    settle("halt with the enable high");
    rc_cmd(0, CMD_RESUME);
    env.rc[0].wait_running();
    settle("resume with the enable high");
    crd(O_RC_STATUS, d);
    // 2. Enable low.
    set_dbgen(0);
    env.rd(17'h0B000, d);
    if (d[3] !== 1'b0) env.fail($sformatf("AUTH_STATUS %08h: DBGEN not 0", d));
    counting = 1;
    for (int i = 0; i < env.num_cores; i++) begin
      h0[i] = env.rc[i].n_halts;
      r0[i] = env.rc[i].n_resumes;
      rc_cmd(i, CMD_HALT);
      rc_cmd(i, CMD_STEP);
      rc_cmd(i, CMD_RESUME);
    end
    set_gate(4'h1);
    set_out(0, 10'(all) | 10'h200);
    sw_pulse(4'h1);
    env.wait_sys(200);
    crd(O_CH_STATUS, d);
    if (d[0] !== 1'b1) env.fail($sformatf("CTM_CH_STATUS %01h: the channel did not fire", d));
    crd(O_INT_STATUS, d);
    if (d[0] !== 1'b1) env.fail($sformatf("CTM_INT_STATUS %01h: the interrupt did not set", d));
    expect_states(4'h0, "commands and a pulse with the enable low");
    acov.sample_gate(auth_cov::GATE_INV_CMD);
    // A core halting by itself in a halt group with every core: only it halts.
    for (int i = 0; i < env.num_cores; i++) set_grp(i, 1, 0, 1, 0);
    env.rc[0].halt_self();
    env.rc[0].wait_halted();
    env.wait_sys(200);
    expect_states(4'h1, "a self-halt in a group with the enable low");
    acov.sample_gate(auth_cov::GATE_INV_SELF);
    rc_cmd(0, CMD_RESUME);
    env.wait_sys(200);
    expect_states(4'h1, "RC_CMD resume with the enable low");
    for (int i = 0; i < env.num_cores; i++) begin
      if (n_rise[i] != 0)
        env.fail($sformatf(
                 "core %0d: %0d run-control requests raised with the enable low", i, n_rise[i]));
      if (env.rc[i].n_halts != h0[i] || env.rc[i].n_resumes != r0[i])
        env.fail($sformatf("core %0d: a handshake with the enable low", i));
    end
    counting = 0;
    // 3. Enable high again: nothing pending is sent.
    set_dbgen(1);
    env.wait_sys(300);
    expect_states(4'h1, "enable back: nothing pending sent");
    for (int i = 0; i < env.num_cores; i++) set_grp(i, 0, 0, 0, 0);
    clear_matrix();
    clear_status();
    rc_cmd(0, CMD_RESUME);
    env.rc[0].wait_running();
    settle("resume after the enable returned");
    // 4. An open halt handshake when the enable falls completes.
    env.rc[0].halt_dly_min = 400;
    env.rc[0].halt_dly_max = 400;
    rc_cmd(0, CMD_HALT);
    wait (env.rc[0].vif.halt_req === 1'b1);
    set_dbgen(0);
    if (env.rc[0].vif.halt_req !== 1'b1) env.fail("the open halt request was withdrawn");
    env.rc[0].wait_halted();
    env.wait_sys(100);
    if (env.rc[0].vif.halt_req !== 1'b0) env.fail("the halt request not released after halted");
    expect_states(4'h1, "open handshake completed with the enable low");
    acov.sample_gate(auth_cov::GATE_INV_OPEN);
    rc_cmd(0, CMD_RESUME);
    env.wait_sys(200);
    expect_states(4'h1, "resume with the enable low after the open handshake");
    set_dbgen(1);
    env.rc[0].halt_dly_min = 0;
    env.rc[0].halt_dly_max = 4;
    rc_cmd(0, CMD_RESUME);
    env.rc[0].wait_running();
    settle("final resume");
    $display("auth_dbgen: %0d cores, no request while the enable was low", env.num_cores);
  endtask
endclass

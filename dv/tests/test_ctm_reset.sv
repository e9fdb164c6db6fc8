// test_ctm_reset: reset under traffic with handshakes open (doc/ctm.rst, Reset). First the
// block is reset with cores in random states (a core halted when its domain leaves reset
// must read HALTED and be resumed normally). Then +ROUNDS rounds: the matrix gets a random
// configuration (groups, gates, masks); each core gets a handshake to hold open: a halt
// request the core model does not answer (stall), a resume or a step request not answered,
// a command written just before the reset (still in its crossing), or nothing; background
// retirement runs on every core and software pulses come for 20 to 60 cycles; the reset
// asserts a random 0 to 8 system cycles after the last command and lasts 64 system cycles;
// the stalled models answer at a random point before or after the reset ends (an answer once
// started completes). After
// the reset: the run-control outputs low, every frame 6 register at its reset value, each
// core's RC_STATUS matching its model (HALTED or RUNNING, idle) once settled; then every
// core halted by RC_CMD and resumed by RC_CMD, checked through the base's reference.
//   +ROUNDS=<n> (default 4)
class test_ctm_reset #(
  int RW = 2
) extends test_ctm_base #(RW);
  bit pulse_stop;  // ends the software-pulse loop
  bit pulse_on;    // the loop runs
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    rc_wrap = 0;
  endfunction

  // The mirror after a reset of the block.
  function void mirror_reset();
    gate = '0;
    hgrp_en = '0;
    rgrp_en = '0;
    for (int ch = 0; ch < 4; ch++) begin
      in_ch[ch] = '0;
      out_ch[ch] = '0;
    end
    for (int i = 0; i < 4; i++) begin
      hgrp[i] = '0;
      rgrp[i] = '0;
    end
  endfunction

  task check_after(string where);
    logic [31:0] d;
    for (int i = 0; i < env.num_cores; i++) begin
      if (env.rc[i].vif.halt_req !== 1'b0 || env.rc[i].vif.resume_req !== 1'b0 ||
          env.rc[i].vif.step !== 1'b0)
        env.fail($sformatf("%s: core %0d run-control outputs high after reset", where, i));
    end
    crd(O_GATE, d);
    if (d != 0) env.fail($sformatf("%s: CTM_GATE %08h after reset", where, d));
    for (int ch = 0; ch < 4; ch++) begin
      crd(O_IN_CH + 12'(4 * ch), d);
      if (d != 0) env.fail($sformatf("%s: CTM_IN_CH[%0d] %08h after reset", where, ch, d));
      crd(O_OUT_CH + 12'(4 * ch), d);
      if (d != 0) env.fail($sformatf("%s: CTM_OUT_CH[%0d] %08h after reset", where, ch, d));
    end
    crd(O_CH_STATUS, d);
    if (d != 0) env.fail($sformatf("%s: CTM_CH_STATUS %08h after reset", where, d));
    crd(O_INT_STATUS, d);
    if (d != 0) env.fail($sformatf("%s: CTM_INT_STATUS %08h after reset", where, d));
    for (int i = 0; i < env.num_cores; i++) begin
      crd(rc_ofs(i, O_RC_CTRL), d);
      if (d != 0) env.fail($sformatf("%s: RC_CTRL_%0d %08h after reset", where, i, d));
    end
    settle({where, ": after reset"});
    for (int i = 0; i < env.num_cores; i++) begin
      crd(rc_ofs(i, O_RC_STATUS), d);
      if ({d[11:8], d[5:0]} != (env.rc[i].is_halted() ? 10'h001 : 10'h002))
        env.fail($sformatf(
                 "%s: core %0d RC_STATUS %03h, core %s",
                 where,
                 i,
                 d[11:0],
                 env.rc[i].is_halted() ? "halted" : "running"
                 ));
    end
    clear_status();
  endtask

  // Every core halted, then every core resumed, by RC_CMD.
  task halt_resume_all(string where);
    stim_t s;
    exp_t e;
    env.start_capture(0);
    clear_matrix();
    s = '{default: 0};
    s.cmd_halt = cores();
    e = predict(s);
    mark();
    for (int i = 0; i < env.num_cores; i++) rc_cmd(i, CMD_HALT);
    settle({where, ": halt all"});
    check_round(e, {where, ": halt all"});
    s = '{default: 0};
    s.cmd_res = cores();
    e = predict(s);
    mark();
    for (int i = 0; i < env.num_cores; i++) rc_cmd(i, CMD_RESUME);
    settle({where, ": resume all"});
    check_round(e, {where, ": resume all"});
    env.check_runctl_capture(where);
  endtask

  task pulses();
    pulse_on = 1;
    while (!pulse_stop) begin
      env.wait_sys($urandom_range(3, 12));
      sw_pulse(4'($urandom));
    end
    pulse_on = 0;
  endtask

  task round(int r);
    bit [3:0] want = 4'($urandom) & cores();
    int kind[4];
    string where = $sformatf("round %0d", r);
    set_states(want, {where, ": start"});
    // Running cores: a halt held open (half), a halt command sent just before the reset, or
    // nothing; halted cores: a resume or a step held open, a resume command, or nothing.
    for (int i = 0; i < env.num_cores; i++) begin
      int unsigned p = $urandom_range(99);
      if (!env.rc[i].is_halted()) kind[i] = (p < 50) ? 0 : ((p < 80) ? 3 : 4);
      else kind[i] = (p < 35) ? 1 : ((p < 70) ? 2 : ((p < 85) ? 3 : 4));
      if (kind[i] <= 2) begin
        env.rc[i].stall = 1;
        rc_cmd(i, (kind[i] == 0) ? CMD_HALT : ((kind[i] == 1) ? CMD_RESUME : CMD_STEP));
      end
    end
    env.wait_sys(40);
    for (int i = 0; i < env.num_cores; i++) begin
      bit open;
      case (kind[i])
        0: open = env.rc[i].vif.halt_req === 1'b1;
        1: open = env.rc[i].vif.resume_req === 1'b1 && env.rc[i].vif.step === 1'b0;
        2: open = env.rc[i].vif.resume_req === 1'b1 && env.rc[i].vif.step === 1'b1;
        default: open = 1;
      endcase
      if (!open) env.fail($sformatf("%s: core %0d: handshake %0d not open", where, i, kind[i]));
    end
    // Then a random matrix (after the handshakes are open: a group halt would cancel a step
    // or resume not yet sent); its outputs halt cores, it only has to be reset.
    for (int i = 0; i < env.num_cores; i++)
      set_grp(i, 1'($urandom), 2'($urandom), 1'($urandom), 2'($urandom));
    for (int ch = 0; ch < 4; ch++) begin
      set_in(ch, $urandom);
      set_out(ch, 10'($urandom) & 10'h30F);
    end
    set_gate(4'($urandom));
    // Software pulses for a while (stopped before the reset: an APB access is not cut).
    pulse_stop = 0;
    fork
      pulses();
    join_none
    env.wait_sys($urandom_range(20, 60));
    pulse_stop = 1;
    wait (!pulse_on);
    for (int i = 0; i < env.num_cores; i++)
      if (kind[i] == 3) rc_cmd(i, env.rc[i].is_halted() ? CMD_RESUME : CMD_HALT);
    env.wait_sys($urandom_range(8));
    $display("%s: handshakes %0d %0d %0d %0d (0 halt, 1 resume, 2 step open, 3 command sent)",
             where, kind[0], kind[1], kind[2], kind[3]);
    fork
      begin
        env.reset_dut(64);
      end
      begin
        env.wait_sys($urandom_range(10, 120));
        for (int i = 0; i < env.num_cores; i++) env.rc[i].stall = 0;
      end
    join
    mirror_reset();
    for (int i = 0; i < env.num_cores; i++) env.rc[i].stall = 0;
    env.wait_sys(20);
    check_after(where);
    halt_resume_all(where);
  endtask

  virtual task body();
    int unsigned rounds = arg_int("ROUNDS", 4);
    bit [3:0] h0;
    for (int i = 0; i < env.num_cores; i++) begin
      env.rc[i].halt_dly_max = 4;
      env.rc[i].resume_dly_max = 4;
      env.rc[i].gap_max = 1;
    end
    // Reset with cores in random states.
    h0 = 4'($urandom) & cores();
    for (int i = 0; i < env.num_cores; i++) env.rc[i].set_state(h0[i]);
    env.wait_sys(4);
    env.reset_dut(64);
    mirror_reset();
    start_bg();
    check_after($sformatf("reset with cores halted %04b", h0));
    halt_resume_all("after the first reset");
    for (int r = 0; r < int'(rounds); r++) round(r);
  endtask
endclass

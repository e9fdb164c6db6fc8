// test_ctm_groups: halt and resume groups (doc/ctm.rst, Halt and resume groups, Command
// queue) with every core retiring random streams in the background. Directed shapes first
// (main; with one core only the single-core shape exists): a core alone, pairs, all cores,
// two disjoint groups, a core in no group beside a group, for halt groups and for resume
// groups, reached by RC_CMD and by a software pulse on a channel routed to halt or resume
// one member; a member halting by itself halts its group one crossing later; a halt for a
// member already halted still halts the rest of its group; a core that leaves the halt by
// itself reads RUNNING and halts again. Then +ROUNDS random rounds: random groups, gates,
// input masks (core-halted inputs, so halts cascade through channels), output masks (halt,
// resume, trigger unit, interrupt), random starting states and a random stimulus (RC_CMD
// halt or resume of one core, software pulses, a core halting by itself); every outcome is
// predicted by the base's reference and checked after the block settles. The core models
// answer with random delays from 0 to 6 cycles and gaps of 0 to 2 cycles with both pins low.
//   +ROUNDS=<n> random rounds (default 40)
//   +COMBO: after the directed shapes, rounds with two input kinds in one stimulus (combos)
class test_ctm_groups #(
  int RW = 2
) extends test_ctm_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task apply(stim_t s);
    if (s.sw != 0) sw_pulse(s.sw);
    for (int i = 0; i < env.num_cores; i++) begin
      if (s.cmd_halt[i]) rc_cmd(i, CMD_HALT);
      if (s.cmd_res[i]) rc_cmd(i, CMD_RESUME);
      if (s.self_halt[i]) env.rc[i].halt_self();
    end
  endtask

  // One round: predict from the present states, apply, settle, check.
  task round(stim_t s, string where);
    exp_t e;
    e = predict(s);
    if (e.ambiguous) env.fail({where, ": directed round with a timing-dependent outcome"});
    mark();
    apply(s);
    settle(where);
    check_round(e, where);
  endtask

  // Halt groups from a list of group numbers (-1: in none), resume groups none.
  task hgroups(int g[4]);
    for (int i = 0; i < env.num_cores; i++) set_grp(i, g[i] >= 0, 2'(g[i] < 0 ? 0 : g[i]), 0, 0);
  endtask

  task rgroups(int g[4]);
    for (int i = 0; i < env.num_cores; i++) set_grp(i, 0, 0, g[i] >= 0, 2'(g[i] < 0 ? 0 : g[i]));
  endtask

  // A halt shape: halt member `via` by RC_CMD (sw = 0) or by a software pulse on channel 2
  // routed to halt it (sw = 1), or by the core itself (sw = 2); every core running first.
  task halt_shape(string nm, int g[4], int via, int how);
    stim_t s;
    set_states(4'h0, {nm, " start"});
    hgroups(g);
    s = '{default: 0};
    case (how)
      0: s.cmd_halt[via] = 1'b1;
      1: begin
        set_out(2, 10'(1 << (OUT_HALT0 + via)));
        set_gate(4'b0100);
        s.sw = 4'b0100;
      end
      default: s.self_halt[via] = 1'b1;
    endcase
    round(s, $sformatf(
          "halt shape %s via core %0d (%s)",
          nm,
          via,
          how == 0 ? "RC_CMD" : (how == 1 ? "channel" : "by itself")
          ));
  endtask

  // A resume shape: every core halted first, resume member `via` by RC_CMD or by a software
  // pulse on channel 1 routed to resume it.
  task resume_shape(string nm, int g[4], int via, int how);
    stim_t s;
    set_states(cores(), {nm, " start"});
    rgroups(g);
    s = '{default: 0};
    if (how == 0) s.cmd_res[via] = 1'b1;
    else begin
      set_out(1, 10'(1 << (OUT_RES0 + via)));
      set_gate(4'b0010);
      s.sw = 4'b0010;
    end
    round(s, $sformatf("resume shape %s via core %0d (%s)", nm, via, how == 0 ? "RC_CMD" : "channel"
          ));
  endtask

  // A halt requested for a member that is already halted still halts the rest of its group
  // (the group expansion does not depend on the member's state): RC_CMD (how 0) or a channel
  // routed to halt it (how 1).
  task halt_halted_member(string nm, int g[4], int via, int how);
    stim_t s;
    set_states(4'(1 << via), {nm, " start"});
    hgroups(g);
    s = '{default: 0};
    if (how == 0) s.cmd_halt[via] = 1'b1;
    else begin
      set_out(3, 10'(1 << (OUT_HALT0 + via)));
      set_gate(4'b1000);
      s.sw = 4'b1000;
    end
    round(s, $sformatf(
          "halt shape %s via halted core %0d (%s)", nm, via, how == 0 ? "RC_CMD" : "channel"));
  endtask

  // A core that leaves the halt by itself (no resume request, a core reset) reads RUNNING
  // and can be halted again.
  task leave_halt(int c);
    stim_t s;
    logic [31:0] st;
    string where = $sformatf("core %0d leaves the halt by itself", c);
    set_states(4'(1 << c), {where, ": start"});
    env.rc[c].set_state(0);
    settle(where);
    crd(rc_ofs(c, O_RC_STATUS), st);
    if ({st[11:8], st[5:0]} != 10'h002)
      env.fail($sformatf("%s: RC_STATUS %03h, expected running", where, st[11:0]));
    clear_status();
    s = '{default: 0};
    s.cmd_halt[c] = 1'b1;
    round(s, {where, ": halted again"});
  endtask

  task directed();
    int alone[4] = '{-1, -1, -1, -1};
    int pairs[4] = '{0, 0, 1, 1};
    int all[4] = '{2, 2, 2, 2};
    int disj[4] = '{3, 1, 3, 1};
    int none[4] = '{1, -1, 1, 3};
    for (int c = 0; c < env.num_cores; c++) begin
      halt_shape("single", alone, c, c % 3);
      resume_shape("single", alone, c, c % 2);
    end
    leave_halt(env.num_cores - 1);
    if (env.num_cores < 4) return;
    halt_halted_member("pairs", pairs, 1, 0);
    halt_halted_member("all", all, 2, 1);
    halt_shape("pairs", pairs, 0, 0);
    halt_shape("pairs", pairs, 3, 1);
    halt_shape("pairs", pairs, 2, 2);
    halt_shape("all", all, 1, 1);
    halt_shape("all", all, 2, 0);
    halt_shape("all", all, 3, 2);
    halt_shape("disjoint", disj, 0, 1);
    halt_shape("disjoint", disj, 3, 0);
    halt_shape("one in none", none, 1, 0);
    halt_shape("one in none", none, 2, 1);
    halt_shape("one in none", none, 0, 2);
    halt_shape("alone in a group", none, 3, 1);
    resume_shape("pairs", pairs, 1, 0);
    resume_shape("pairs", pairs, 2, 1);
    resume_shape("all", all, 0, 1);
    resume_shape("all", all, 3, 0);
    resume_shape("disjoint", disj, 2, 0);
    resume_shape("disjoint", disj, 1, 1);
    resume_shape("one in none", none, 1, 1);
    resume_shape("one in none", none, 2, 0);
    resume_shape("alone in a group", none, 3, 0);
  endtask

  // +COMBO: rounds whose stimulus has two input kinds that act on different cores or
  // outputs, so that the input class (the first kind of the stimulus, test_ctm_cov) meets an
  // output class that this kind alone cannot give: a halt command for a core already halted
  // or a resume command for a running core (neither changes anything) beside a software pulse
  // on channel 0 or a command for another core that gives the output; a software pulse into
  // the closed gate of channel 0 beside a command or a core halting by itself. No groups and
  // no event routed into a channel, so nothing cascades; predicted and checked as every round.
  task combo(string nm, bit [3:0] start, stim_t s, bit [9:0] om0, bit [3:0] g);
    clear_matrix();
    set_states(start & cores(), {nm, " start"});
    set_out(0, om0);
    set_gate(g);
    round(s, {"combo: ", nm});
  endtask

  task combos();
    stim_t s;
    bit [9:0] trig = 10'(1) << OUT_TRIG;
    bit [9:0] irq = 10'(1) << OUT_IRQ;
    s = '{default: 0};
    s.cmd_halt[0] = 1'b1;
    s.sw = 4'b0001;
    combo("halt command for a halted core, pulse to the trigger unit", 4'b0001, s, trig, 4'h1);
    combo("halt command for a halted core, pulse to the interrupt", 4'b0001, s, irq, 4'h1);
    combo("halt command for a running core, pulse into a closed gate", 4'b0000, s, trig, 4'h0);
    s = '{default: 0};
    s.cmd_res[0] = 1'b1;
    s.sw = 4'b0001;
    combo("resume command for a running core, pulse to the trigger unit", 4'b0000, s, trig, 4'h1);
    combo("resume command for a running core, pulse to the interrupt", 4'b0000, s, irq, 4'h1);
    combo("resume command for a halted core, pulse to the trigger unit", 4'b0001, s, trig, 4'h1);
    combo("resume command for a halted core, pulse into a closed gate", 4'b0001, s, trig, 4'h0);
    s = '{default: 0};
    s.self_halt[0] = 1'b1;
    s.sw = 4'b0001;
    combo("core 0 halts by itself, pulse into a closed gate", 4'b0000, s, trig, 4'h0);
    if (env.num_cores < 2) return;
    s = '{default: 0};
    s.cmd_halt[0] = 1'b1;
    s.cmd_res[1] = 1'b1;
    combo("halt command for halted core 0, resume command for halted core 1", 4'b0011, s, 10'h0,
          4'h0);
    s = '{default: 0};
    s.cmd_res[0] = 1'b1;
    s.sw = 4'b0001;
    combo("resume command for running core 0, pulse halts core 1", 4'b0000, s,
          10'(1) << (OUT_HALT0 + 1), 4'h1);
  endtask

  function void show_config(string where);
    string g = "";
    for (int i = 0; i < env.num_cores; i++)
    g = {
      g,
      $sformatf(
        " core %0d: halt %s, resume %s;",
        i,
        hgrp_en[i] ? $sformatf(
          "%0d", hgrp[i]
        ) : "-",
        rgrp_en[i] ? $sformatf(
          "%0d", rgrp[i]
        ) : "-"
      )
    };
    $display("%s: groups%s gates %01h", where, g, gate);
    for (int ch = 0; ch < 4; ch++)
    $display("%s: channel %0d in %08h out %03h", where, ch, in_ch[ch], out_ch[ch]);
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // A random configuration and stimulus; redrawn while the outcome depends on timing.
  task random_round(int r);
    stim_t s;
    exp_t e;
    bit [3:0] want;
    bit [3:0] h;
    int tries = 0;
    want = 4'($urandom) & cores();
    set_states(want, $sformatf("random round %0d start", r));
    h = cur_halted();
    do begin
      for (int i = 0; i < env.num_cores; i++) begin
        hgrp_en[i] = chance(60);
        hgrp[i] = 2'($urandom);
        rgrp_en[i] = chance(60);
        rgrp[i] = 2'($urandom);
      end
      gate = chance(20) ? 4'($urandom) : 4'hF;
      for (int ch = 0; ch < 4; ch++) begin
        in_ch[ch] = '0;
        for (int i = 0; i < env.num_cores; i++) if (chance(25)) in_ch[ch][EVT_HALT0+i] = 1'b1;
        out_ch[ch] = '0;
        for (int i = 0; i < env.num_cores; i++) begin
          if (chance(30)) out_ch[ch][OUT_HALT0+i] = 1'b1;
          if (chance(20)) out_ch[ch][OUT_RES0+i] = 1'b1;
        end
        out_ch[ch][OUT_TRIG] = chance(40);
        out_ch[ch][OUT_IRQ] = chance(40);
      end
      s = '{default: 0};
      case ($urandom_range(
        3
      ))
        0: s.cmd_halt[$urandom_range(env.num_cores - 1)] = 1'b1;
        1: s.cmd_res[$urandom_range(env.num_cores - 1)] = 1'b1;
        2: s.sw = 4'($urandom_range(15, 1));
        default: begin
          int i = $urandom_range(env.num_cores - 1);
          // A core halts by itself only while it runs.
          if (!h[i]) s.self_halt[i] = 1'b1;
          else s.cmd_halt[i] = 1'b1;
        end
      endcase
      e = predict(s);
      if (e.ambiguous) n_redraws++;
      if (++tries > 50) env.fail("no random round without a timing-dependent outcome");
    end while (e.ambiguous);
    for (int i = 0; i < env.num_cores; i++) set_grp(i, hgrp_en[i], hgrp[i], rgrp_en[i], rgrp[i]);
    for (int ch = 0; ch < 4; ch++) begin
      set_in(ch, in_ch[ch]);
      set_out(ch, out_ch[ch]);
    end
    set_gate(gate);
    $display("round %0d: halted %04b; pulses %01h, halt %04b, resume %04b, self %04b", r, h, s.sw,
             s.cmd_halt, s.cmd_res, s.self_halt);
    $display("round %0d: expected halted %04b, channels %01h", r, e.halted, e.fired);
    show_config($sformatf("round %0d", r));
    mark();
    apply(s);
    settle($sformatf("random round %0d", r));
    check_round(e, $sformatf("random round %0d", r));
  endtask

  virtual task body();
    int unsigned rounds = arg_int("ROUNDS", 40);
    for (int i = 0; i < env.num_cores; i++) begin
      env.rc[i].halt_dly_max = 6;
      env.rc[i].resume_dly_max = 6;
      env.rc[i].gap_max = 2;
    end
    start_bg();
    clear_matrix();
    clear_status();
    directed();
    if ($test$plusargs("COMBO")) combos();
    for (int r = 0; r < int'(rounds); r++) random_round(r);
    $display("ctm_groups: %0d rounds checked, %0d random draws redrawn", n_rounds, n_redraws);
  endtask
endclass

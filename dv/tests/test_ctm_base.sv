// test_ctm_base: base of the tb_dts tests of the cross-trigger matrix and run control
// (doc/ctm.rst). It extends the trigger tests' base (comparator programming with the lock
// protocol, the trigger unit's registers, the tap drivers) and adds:
// * frame 6 access with a mirror of the matrix configuration (gates, input and output masks,
//   halt and resume groups);
// * the reference of the matrix, written from doc/ctm.rst (Channels and outputs, Halt and
//   resume groups): for one stimulus (event inputs, software pulses, run-control commands,
//   cores halting by themselves) it predicts the channels that fire, the cores that halt and
//   resume, the interrupt and trigger-unit pulses, following every core-halted event through
//   its group and the input masks until nothing changes; a stimulus whose outcome depends
//   on timing (a core both halted and resumed, other than resumed by its own halted event
//   with no other halt for it) is flagged and the tests draw another;
// * the check of a round after the block has settled (every RC_STATUS idle twice in a row,
//   40 system cycles apart, no core model in the middle of an answer): core states and
//   handshake counts from the core models, RC_STATUS, RC_EVENT, CTM_CH_STATUS,
//   CTM_INT_STATUS, IRQ_STATUS[0] and the trigger unit's cross-trigger pulses
//   (test_ctm_hooks);
// * background retirement on every core (random streams in chunks, held while a core is
//   halted) and directed slots injected between chunks (a comparator's pc);
// * the stimuli of every input class: a comparator hit on a core's pc, the trigger, a core
//   halting by itself, a monitor counter overflow (tap 0's cycle counter preloaded near its
//   end through test_pmu_hooks) and a software pulse.
// Each test's body runs inside one capture of the on-chip sink with the system source enabled
// (rc_wrap; a test that resets the block captures around its own phases instead): at the
// end every PKT_RUNCTL packet is checked against the events of the cores' run-control pins
// (dts_env.check_runctl_capture).
class test_ctm_base #(
  int RW = 2  // retirement slots per core
) extends test_trig_base #(RW);
  localparam logic [16:0] A_CTM = 17'h06000;
  localparam logic [11:0] O_GATE = 12'h000;
  localparam logic [11:0] O_SWPULSE = 12'h004;
  localparam logic [11:0] O_CH_STATUS = 12'h008;
  localparam logic [11:0] O_INT_STATUS = 12'h00C;
  localparam logic [11:0] O_IN_CH = 12'h010;  // + 4 ch
  localparam logic [11:0] O_OUT_CH = 12'h020;  // + 4 ch
  localparam logic [11:0] O_RC_CTRL = 12'h100;  // + 0x10 i
  localparam logic [11:0] O_RC_CMD = 12'h104;
  localparam logic [11:0] O_RC_STATUS = 12'h108;
  localparam logic [11:0] O_RC_EVENT = 12'h10C;
  // Event inputs and output bits (doc/ctm.rst, Event inputs, Channels and outputs)
  localparam int EVT_CMP0 = 0;
  localparam int EVT_TRIG = 8;
  localparam int EVT_HALT0 = 12;
  localparam int EVT_MON0 = 16;
  localparam int OUT_HALT0 = 0;
  localparam int OUT_RES0 = 4;
  localparam int OUT_TRIG = 8;
  localparam int OUT_IRQ = 9;
  localparam logic [31:0] IN_MASK_RW = 32'h000F_F1FF;  // inputs that are not reserved
  localparam logic [31:0] CMD_HALT = 32'h1;
  localparam logic [31:0] CMD_RESUME = 32'h2;
  localparam logic [31:0] CMD_STEP = 32'h4;
  // RC_STATUS fields
  localparam int ST_HALTED = 0;
  localparam int ST_RUNNING = 1;
  localparam int ST_HALT_OPEN = 2;
  localparam int ST_RESUME_OPEN = 3;
  localparam int ST_STEP_OPEN = 4;
  localparam int ST_BUSY = 5;
  localparam int ST_STEP_RET = 6;  // [7:6]
  // RC_EVENT fields
  localparam int EV_HALTED = 0;
  localparam int EV_STEP = 1;
  localparam int EV_RESUMED = 2;
  // Frame 4 of the first tap's monitor: control and command (doc/pmu.rst)
  localparam logic [16:0] A_PMU0 = 17'h18000;
  localparam logic [31:0] PMU_CTRL_EN = 32'h20;
  localparam logic [31:0] PMU_CMD_START = 32'h1;
  localparam logic [31:0] PMU_CMD_STOP = 32'h2;
  localparam longint unsigned PMU_CYCLE_MAX = 64'h0000_FFFF_FFFF_FFFF;
  // pcs never retired by the background streams (gen_random uses 0x8000_0000 and up)
  localparam logic [63:0] INJ_PC = 64'h0000_0000_4000_0000;
  localparam logic [63:0] TAP_ADDR = 64'h0000_0012_3400_0000;  // tap 0 read addresses

  // Configuration mirror
  bit [3:0]  gate;
  bit [31:0] in_ch[4];
  bit [9:0]  out_ch[4];
  bit [3:0]  hgrp_en;
  bit [3:0]  rgrp_en;
  bit [1:0]  hgrp[4];
  bit [1:0]  rgrp[4];

  // A stimulus and its predicted outcome
  typedef struct {
    bit [31:0] evts;       // event inputs (one system cycle)
    bit [3:0]  sw;         // CTM_SWPULSE channels
    bit [3:0]  cmd_halt;   // RC_CMD.HALT per core
    bit [3:0]  cmd_res;    // RC_CMD.RESUME per core
    bit [3:0]  self_halt;  // cores halting by themselves
  } stim_t;

  typedef struct {
    bit [3:0]    halted;    // every core's state afterwards
    bit [3:0]    new_halt;  // cores that halt (halted event)
    bit [3:0]    resumed;   // cores that resume
    bit [3:0]    fired;     // CTM_CH_STATUS
    bit [3:0]    irq;       // CTM_INT_STATUS
    int unsigned n_ext[4];  // channel events routed to the trigger unit
    bit [3:0]    ext_min;   // the count of n_ext[ch] is a lower bound (merging possible)
    bit          ambiguous; // the outcome depends on timing
    bit [3:0]    blocked;   // channels of the stimulus itself that a closed gate blocks
  } exp_t;

  // Counters at the start of a round
  int unsigned    halts0[4];
  int unsigned    selfs0[4];
  int unsigned    resumes0[4];
  int unsigned    steps0[4];
  longint unsigned ext0[4];

  // Background retirement
  bit          bg_on[4];
  bit          bg_busy[4];      // a chunk is being driven
  int unsigned bg_chunk = 300;  // events per random chunk
  int unsigned bg_trap_pct = 0;
  int unsigned bg_seed[4];
  retire_bfm#(RW)::slot_t inj_q[4][$];  // directed slots, driven before the next chunk
  realtime     inj_t[4][$];             // rising edge starting the cycle of each injected pc

  // Round statistics and cover points
  int unsigned n_rounds;
  int unsigned n_redraws;
  stim_t       cur;  // the stimulus of the last prediction
  test_ctm_cov ccov;

  bit          rc_wrap = 1;  // run() wraps body() in one capture with the run-control check

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    ccov = new();
    env.rc_check = 1;
  endfunction

  virtual task run();
    if (rc_wrap) env.start_capture(0);
    body();
    if (rc_wrap) env.check_runctl_capture(name);
  endtask

  virtual task body();
    env.fail({"test ", name, " has no body()"});
  endtask

  // ---------------------------------------------------------------------------------------
  // Frame 6
  // ---------------------------------------------------------------------------------------
  task cwr(logic [11:0] ofs, logic [31:0] d);
    env.wr(A_CTM + 17'(ofs), d);
  endtask

  task crd(logic [11:0] ofs, output logic [31:0] d);
    env.rd(A_CTM + 17'(ofs), d);
  endtask

  function logic [11:0] rc_ofs(int i, logic [11:0] reg_ofs);
    return 12'(reg_ofs + 12'h010 * i);
  endfunction

  task set_gate(bit [3:0] g);
    gate = g;
    cwr(O_GATE, 32'(g));
  endtask

  task set_in(int ch, bit [31:0] m);
    in_ch[ch] = m & IN_MASK_RW;
    cwr(O_IN_CH + 12'(4 * ch), m);
  endtask

  task set_out(int ch, bit [9:0] m);
    out_ch[ch] = m;
    cwr(O_OUT_CH + 12'(4 * ch), 32'(m));
  endtask

  function logic [31:0] rc_ctrl_word(int i);
    return {25'h0, rgrp_en[i], rgrp[i], 1'b0, hgrp_en[i], hgrp[i]};
  endfunction

  task set_grp(int i, bit hen, bit [1:0] hg, bit ren, bit [1:0] rg);
    hgrp_en[i] = hen;
    hgrp[i] = hg;
    rgrp_en[i] = ren;
    rgrp[i] = rg;
    cwr(rc_ofs(i, O_RC_CTRL), rc_ctrl_word(i));
  endtask

  task rc_cmd(int i, logic [31:0] cmd);
    cwr(rc_ofs(i, O_RC_CMD), cmd);
  endtask

  task sw_pulse(bit [3:0] m);
    cwr(O_SWPULSE, 32'(m));
  endtask

  // Every channel closed and unmapped, no groups.
  task clear_matrix();
    set_gate(4'h0);
    for (int ch = 0; ch < 4; ch++) begin
      set_in(ch, 32'h0);
      set_out(ch, 10'h0);
    end
    for (int i = 0; i < env.num_cores; i++) set_grp(i, 0, 0, 0, 0);
  endtask

  // W1C of every status and sticky event, IRQ_STATUS[0] included.
  task clear_status();
    cwr(O_CH_STATUS, 32'hF);
    cwr(O_INT_STATUS, 32'hF);
    for (int i = 0; i < env.num_cores; i++) cwr(rc_ofs(i, O_RC_EVENT), 32'h7);
    env.wr(A_IRQ_STATUS, 32'h1);
  endtask

  // ---------------------------------------------------------------------------------------
  // Reference of the matrix
  // ---------------------------------------------------------------------------------------
  function bit [3:0] cores();
    return 4'((1 << env.num_cores) - 1);
  endfunction

  function bit same_h(int i, int m);
    return (i == m) || (hgrp_en[i] && hgrp_en[m] && hgrp[i] == hgrp[m]);
  endfunction

  function bit same_r(int i, int m);
    return (i == m) || (rgrp_en[i] && rgrp_en[m] && rgrp[i] == rgrp[m]);
  endfunction

  // Cores in the halt (resume) groups of the cores of m.
  function bit [3:0] grp_h(bit [3:0] m);
    bit [3:0] r = '0;
    for (int i = 0; i < env.num_cores; i++)
    for (int k = 0; k < env.num_cores; k++) if (m[k] && same_h(i, k)) r[i] = 1'b1;
    return r;
  endfunction

  function bit [3:0] grp_r(bit [3:0] m);
    bit [3:0] r = '0;
    for (int i = 0; i < env.num_cores; i++)
    for (int k = 0; k < env.num_cores; k++) if (m[k] && same_r(i, k)) r[i] = 1'b1;
    return r;
  endfunction

  function bit [3:0] cur_halted();
    bit [3:0] h = '0;
    for (int i = 0; i < env.num_cores; i++) h[i] = env.rc[i].is_halted();
    return h;
  endfunction

  // The outcome of stimulus s from the cores' present states. Inputs of absent cores and
  // taps never occur (the caller does not stimulate them).
  function exp_t predict(stim_t s);
    typedef struct {
      bit [31:0] evts;
      bit [3:0]  sw;
      bit [3:0]  halt;     // halt events before the group expansion (commands)
      bit [3:0]  grp;      // halt events of a core-halted event's group (not expanded again)
      bit [3:0]  res;      // resume events before the group expansion
      bit        cascade;  // caused by a core-halted event (arrives later, may merge)
      int        owner;    // the core whose halted event this is (-1: the stimulus)
    } item_t;
    item_t q[$];
    item_t it;
    exp_t e;
    bit [3:0] h;
    int unsigned n_hev[4];  // halt events for core i (or its own halt by itself)
    bit [3:0] res_other;    // a resume of core i not from its own halted event
    int unsigned n_items;
    cur = s;
    e = '{default: 0};
    for (int ch = 0; ch < 4; ch++)
    if (((|(s.evts & in_ch[ch])) || s.sw[ch]) && !gate[ch]) e.blocked[ch] = 1'b1;
    n_hev = '{default: 0};
    res_other = '0;
    n_items = 0;
    h = cur_halted();
    it.evts = s.evts;
    it.sw = s.sw;
    it.halt = s.cmd_halt & cores();
    it.res = s.cmd_res & cores();
    it.cascade = 0;
    it.owner = -1;
    q.push_back(it);
    // Cores halting by themselves: their halted event goes to their group and the inputs.
    for (int i = 0; i < env.num_cores; i++) begin
      if (!s.self_halt[i] || h[i]) continue;
      h[i] = 1'b1;
      e.new_halt[i] = 1'b1;
      n_hev[i]++;
      it = '{default: 0};
      it.evts = 32'(1) << (EVT_HALT0 + i);
      it.grp = grp_h(4'(1 << i)) & ~4'(1 << i);
      it.cascade = 1;
      it.owner = i;
      q.push_back(it);
    end
    while (q.size() != 0) begin
      bit [3:0] chan = '0;
      bit [3:0] hd;
      bit [3:0] rd;
      bit [3:0] hev;
      bit [3:0] rev;
      // A core resumed by a cascade and halted again can loop (so does the hardware).
      if (++n_items > 32) begin
        e.ambiguous = 1'b1;
        break;
      end
      it = q.pop_front();
      for (int ch = 0; ch < 4; ch++)
      if (((|(it.evts & in_ch[ch])) || it.sw[ch]) && gate[ch]) chan[ch] = 1'b1;
      e.fired |= chan;
      hd = it.halt;
      rd = it.res;
      for (int ch = 0; ch < 4; ch++) begin
        if (!chan[ch]) continue;
        hd |= out_ch[ch][OUT_HALT0+:4];
        rd |= out_ch[ch][OUT_RES0+:4];
        if (out_ch[ch][OUT_TRIG]) begin
          e.n_ext[ch]++;
          if (it.cascade) e.ext_min[ch] = 1'b1;
        end
        if (out_ch[ch][OUT_IRQ]) e.irq[ch] = 1'b1;
      end
      // Channels and commands halt whole groups; a core-halted event halts the other
      // members of its group directly.
      hev = grp_h(hd & cores()) | it.grp;
      rev = grp_r(rd & cores()) & ~hev;  // a resume with a halt in one cycle is dropped
      for (int i = 0; i < env.num_cores; i++) begin
        if (rev[i] && it.owner != i) res_other[i] = 1'b1;
        if (hev[i]) n_hev[i]++;
        if (rev[i] && h[i]) begin
          h[i] = 1'b0;
          e.resumed[i] = 1'b1;
        end
      end
      for (int i = 0; i < env.num_cores; i++) begin
        if (!hev[i] || h[i]) continue;
        h[i] = 1'b1;
        e.new_halt[i] = 1'b1;
        it = '{default: 0};
        it.evts = 32'(1) << (EVT_HALT0 + i);
        it.grp = grp_h(4'(1 << i)) & ~4'(1 << i);
        it.cascade = 1;
        it.owner = i;
        q.push_back(it);
      end
    end
    // A core both halted and resumed: the order of the two depends on the crossings, unless
    // the resume comes from the core's own halted event (after its halt, in one cycle with no
    // halt request for it, doc/ctm.rst) and nothing else asks to halt it.
    for (int i = 0; i < env.num_cores; i++)
    if (e.resumed[i] && e.new_halt[i] && (res_other[i] || n_hev[i] != 1)) e.ambiguous = 1'b1;
    e.halted = h;
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Rounds: start, settle, check
  // ---------------------------------------------------------------------------------------
  function void mark();
    for (int i = 0; i < env.num_cores; i++) begin
      halts0[i]   = env.rc[i].n_halts;
      selfs0[i]   = env.rc[i].n_self_halts;
      resumes0[i] = env.rc[i].n_resumes;
      steps0[i]   = env.rc[i].n_steps;
    end
    for (int ch = 0; ch < 4; ch++) ext0[ch] = test_ctm_hooks::n_ext[ch];
  endfunction

  // Waits until no handshake is open or pending anywhere: two polls in a row, 40 system
  // cycles apart, with every RC_STATUS idle and no core model in the middle of an answer.
  task settle(string where, int unsigned max_polls = 200);
    int unsigned idle = 0;
    int unsigned polls = 0;
    while (idle < 2) begin
      bit busy = 0;
      logic [31:0] st;
      env.wait_sys(40);
      for (int i = 0; i < env.num_cores; i++) begin
        if (!(env.rc[i].state inside {rc_core_model#(RW)::RC_RUNNING,
                                       rc_core_model#(RW)::RC_HALTED}))
          busy = 1;
        crd(rc_ofs(i, O_RC_STATUS), st);
        if (st[ST_BUSY] || st[ST_HALT_OPEN] || st[ST_RESUME_OPEN] || st[ST_STEP_OPEN]) busy = 1;
      end
      idle = busy ? 0 : idle + 1;
      if (++polls > max_polls) begin
        dump_rc();
        env.fail($sformatf("%s: run control still busy after %0d polls", where, polls));
      end
    end
  endtask

  task dump_rc();
    logic [31:0] d;
    for (int i = 0; i < env.num_cores; i++) begin
      crd(rc_ofs(i, O_RC_STATUS), d);
      $display("core %0d: RC_STATUS %03h, model state %s, halt_req %0b resume_req %0b step %0b", i,
               d, env.rc[i].state.name(), env.rc[i].vif.halt_req, env.rc[i].vif.resume_req,
               env.rc[i].vif.step);
    end
    crd(O_CH_STATUS, d);
    $display("CTM_CH_STATUS %01h", d);
  endtask

  // The settled block against e; clears the sticky statuses it read. trig_fired: the trigger
  // unit fired in this round (it sets IRQ_STATUS[0] too).
  task check_round(exp_t e, string where, bit trig_fired = 0);
    logic [31:0] d;
    for (int i = 0; i < env.num_cores; i++) begin
      int unsigned nh = env.rc[i].n_halts - halts0[i] + env.rc[i].n_self_halts - selfs0[i];
      int unsigned nr = env.rc[i].n_resumes - resumes0[i];
      if (env.rc[i].is_halted() != e.halted[i])
        env.fail($sformatf(
                 "%s: core %0d %s, expected %s",
                 where,
                 i,
                 env.rc[i].is_halted() ? "halted" : "running",
                 e.halted[i] ? "halted" : "running"
                 ));
      if (nh != 32'(e.new_halt[i]))
        env.fail($sformatf(
                 "%s: core %0d halted %0d times, expected %0d", where, i, nh, e.new_halt[i]));
      if (nr != 32'(e.resumed[i]))
        env.fail($sformatf(
                 "%s: core %0d resumed %0d times, expected %0d", where, i, nr, e.resumed[i]));
      if (env.rc[i].n_steps != steps0[i]) env.fail($sformatf("%s: core %0d stepped", where, i));
      // STEP_RET [7:6] keeps the count of the last step.
      crd(rc_ofs(i, O_RC_STATUS), d);
      if ({d[11:8], d[5:0]} != (e.halted[i] ? 10'h001 : 10'h002))
        env.fail($sformatf(
                 "%s: core %0d RC_STATUS %03h, expected %03h (STEP_RET aside)",
                 where,
                 i,
                 d[11:0],
                 e.halted[i] ? 12'h001 : 12'h002
                 ));
      crd(rc_ofs(i, O_RC_EVENT), d);
      if (d[2:0] != {e.resumed[i], 1'b0, e.new_halt[i]})
        env.fail($sformatf(
                 "%s: core %0d RC_EVENT %01h, expected %01h",
                 where,
                 i,
                 d[2:0],
                 {
                   e.resumed[i], 1'b0, e.new_halt[i]
                 }
                 ));
      cwr(rc_ofs(i, O_RC_EVENT), 32'h7);
    end
    crd(O_CH_STATUS, d);
    if (d[3:0] != e.fired)
      env.fail($sformatf("%s: CTM_CH_STATUS %01h, expected %01h", where, d[3:0], e.fired));
    crd(O_INT_STATUS, d);
    if (d[3:0] != e.irq)
      env.fail($sformatf("%s: CTM_INT_STATUS %01h, expected %01h", where, d[3:0], e.irq));
    env.rd(A_IRQ_STATUS, d);
    if (!trig_fired && d[0] != (e.irq != 0))
      env.fail($sformatf("%s: IRQ_STATUS %01h, channel interrupts %01h", where, d[2:0], e.irq));
    for (int ch = 0; ch < 4; ch++) begin
      longint unsigned n = test_ctm_hooks::n_ext[ch] - ext0[ch];
      bit ok = e.ext_min[ch] ? (n >= 1 && n <= e.n_ext[ch]) : (n == e.n_ext[ch]);
      if (!ok)
        env.fail($sformatf(
                 "%s: channel %0d: %0d pulses to the trigger unit, expected %s%0d",
                 where,
                 ch,
                 n,
                 e.ext_min[ch] ? "1 to " : "",
                 e.n_ext[ch]
                 ));
    end
    clear_status();
    n_rounds++;
    sample_cov(e);
  endtask

  function void sample_cov(exp_t e);
    test_ctm_cov::in_e in_cls;
    int unsigned big = 0;
    int unsigned alone = 0;
    bit [3:0] ext;
    if (cur.cmd_halt != 0) in_cls = test_ctm_cov::IN_CMD_HALT;
    else if (cur.cmd_res != 0) in_cls = test_ctm_cov::IN_CMD_RESUME;
    else if (cur.self_halt != 0) in_cls = test_ctm_cov::IN_SELF_HALT;
    else if (cur.evts[EVT_TRIG]) in_cls = test_ctm_cov::IN_TRIG;
    else if (cur.evts[7:0] != 0) in_cls = test_ctm_cov::IN_CMP;
    else if (cur.evts[EVT_MON0+:4] != 0) in_cls = test_ctm_cov::IN_MON;
    else if (cur.sw != 0) in_cls = test_ctm_cov::IN_SWPULSE;
    else in_cls = test_ctm_cov::IN_NONE;
    for (int g = 0; g < 4; g++) begin
      int unsigned n = 0;
      for (int i = 0; i < env.num_cores; i++) if (hgrp_en[i] && hgrp[i] == 2'(g)) n++;
      if (n >= 2) big++;
    end
    for (int i = 0; i < env.num_cores; i++) if (!hgrp_en[i]) alone++;
    for (int ch = 0; ch < 4; ch++) ext[ch] = (e.n_ext[ch] != 0);
    ccov.sample_round(in_cls, e.new_halt, e.resumed, ext, e.irq, e.blocked != 0, big, alone);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Background retirement and injected slots
  // ---------------------------------------------------------------------------------------
  task bg_core(int c);
    forever begin
      wait (bg_on[c]);
      bg_busy[c] = 1;
      if (inj_q[c].size() != 0) begin
        env.rt[c].clear();
        while (inj_q[c].size() != 0) begin
          retire_bfm #(RW)::slot_t s = inj_q[c].pop_front();
          env.rt[c].push(s.pc, s.itype, s.priv, s.cause);
        end
      end else begin
        env.rt[c].gen_random(bg_chunk, bg_seed[c], bg_trap_pct);
        bg_seed[c] = bg_seed[c] * 1103515245 + 12345;
      end
      env.rt[c].bubble_pct = 40;
      env.rt[c].run();
      bg_busy[c] = 0;
    end
  endtask

  // Records the rising edge that starts each cycle in which an injected pc is at core c's
  // pins (the cycle-0 reference of the halt latency).
  task inj_mon(int c);
    realtime t_pos;
    forever begin
      @(posedge env.cvif[c].clk);
      t_pos = $realtime;
      @(negedge env.cvif[c].clk);
      for (int k = 0; k < RW; k++)
      if (env.rvif[c].valid[k] === 1'b1 && env.rvif[c].pc[k][63:24] == INJ_PC[63:24])
        inj_t[c].push_back(t_pos);
    end
  endtask

  function void start_bg();
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      bg_seed[cc] = env.seed * 977 + 31 * cc + 7;
      bg_on[cc] = 1;
      fork
        bg_core(cc);
        inj_mon(cc);
      join_none
    end
  endfunction

  // Queues pc on core c (a sequential slot), driven after the current chunk.
  function void inject_pc(int c, logic [63:0] pc);
    retire_bfm #(RW)::slot_t s;
    s.pc = pc;
    s.itype = idl_pkg::ITYPE_SEQ;
    s.priv = idl_pkg::PRIV_M;
    s.cause = '0;
    inj_q[c].push_back(s);
  endfunction

  // Waits until the injected slots of core c have been driven (the core must be running).
  task wait_injected(int c, int unsigned n0);
    int unsigned guard = 0;
    while (inj_t[c].size() <= n0) begin
      env.wait_sys(10);
      if (++guard > 2000) env.fail($sformatf("core %0d: injected pc not retired", c));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Stimuli of the input classes
  // ---------------------------------------------------------------------------------------
  // Comparator k equal to the injected pc of core c (enabled, its hits go to the matrix).
  task cmp_on(int k, int c);
    set_cmp_eq(k, idl_sys_model_pkg::CSRC_PC, c, INJ_PC + 64'(k) * 64'h100);
  endtask

  task cmp_off(int k);
    idl_sys_model_pkg::cmp_cfg_t off;
    off = mdl.cmp[k];
    off.en = 0;
    mdl.write_cmp(k, off);
    twr(cmp_ofs(k, 0), mdl.cmp_ctrl_word(k));
  endtask

  // Comparator k equal to a read address on tap 0 (its system slice).
  task cmp_on_tap(int k);
    set_cmp_eq(k, idl_sys_model_pkg::CSRC_AR, 0, TAP_ADDR + 64'(k) * 64'h40);
  endtask

  // One read-address handshake on tap 0 that comparator k (cmp_on_tap) matches.
  task cmp_hit_tap(int k);
    drv[0].hs(trig_tap_drv::CH_AR, TAP_ADDR + 64'(k) * 64'h40);
    drv[0].put(trig_tap_drv::CH_AR, 64'h0);
    drv[0].gap(4);
  endtask

  // One hit of comparator k (cmp_on(k, c) before): its pc retires once on core c.
  task cmp_hit(int k, int c);
    int unsigned n0 = inj_t[c].size();
    inject_pc(c, INJ_PC + 64'(k) * 64'h100);
    wait_injected(c, n0);
  endtask

  // One trigger: armed on event EVT_CMP0 + k, then one hit of comparator k on core c.
  task trig_fire(int k, int c);
    twr(12'h000, 32'h0);
    twr(12'h000, 32'h1 | 32'h2 | 32'h4 | (32'(EVT_CMP0 + k) << 8));
    cmp_hit(k, c);
  endtask

  // One overflow of tap 0's monitor: its cycle counter preloaded 40 cycles before its end
  // while stopped, then started; stopped again after the overflow.
  task mon_ovf();
    env.wr(A_PMU0 + 17'h000, PMU_CTRL_EN);
    env.wr(A_PMU0 + 17'h004, PMU_CMD_STOP);
    env.wait_sys(4);
    test_pmu_hooks::preload_which = test_pmu_hooks::PL_CYCLE;
    test_pmu_hooks::preload_value = PMU_CYCLE_MAX - 40;
    test_pmu_hooks::preload_served = 0;
    test_pmu_hooks::preload_req = 1;
    wait (test_pmu_hooks::preload_served);
    env.wr(A_PMU0 + 17'h004, PMU_CMD_START);
    env.wait_sys(80);
    env.wr(A_PMU0 + 17'h004, PMU_CMD_STOP);
  endtask

  // Halts or resumes cores by RC_CMD with the matrix cleared first (no groups, no channels),
  // then settles: the starting state of the next round.
  task set_states(bit [3:0] want, string where);
    bit [3:0] h;
    clear_matrix();
    h = cur_halted();
    for (int i = 0; i < env.num_cores; i++) begin
      if (want[i] && !h[i]) rc_cmd(i, CMD_HALT);
      if (!want[i] && h[i]) rc_cmd(i, CMD_RESUME);
    end
    settle(where);
    if (cur_halted() != (want & cores()))
      env.fail($sformatf("%s: cores halted %04b, wanted %04b", where, cur_halted(), want));
    clear_status();
  endtask
endclass

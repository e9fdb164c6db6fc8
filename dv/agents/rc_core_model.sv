// rc_core_model: the run-control side of one core (doc/ctm.rst, Run control of one core, core
// pins), on its rc_if, holding the core's retirement (its retire_bfm) while the core is halted.
//
// API (tb_dts makes one per core, env.rc[c], running from time 0 with the core running):
//   Knobs, in core cycles (0 allowed; each handshake draws uniformly in [min, max]):
//     halt_dly_min/max     halt request (or halt_self) first seen to halted high; the core
//                          keeps retiring meanwhile
//     resume_dly_min/max   resume request first seen to halted low; no retirement meanwhile
//     gap_min/max          cycles with halted and running both low on each change of state
//                          (0: both change at one edge)
//     step_dly_min/max     the step's one event to halted high
//     step_hint            1: the core treats rc_step_o as a hint: it resumes normally and
//                          stops only on the block's halt request (retiring meanwhile)
//     stall                while 1 nothing progresses (an open handshake stays open)
//     step_wait_max        cycles a step may wait for an event to retire (then the test fails)
//   Actions:
//     halt_self()          the core halts on its own (a breakpoint), with a halt delay; taken
//                          at the next cycle in RC_RUNNING, ignored when called in RC_HALTED
//     set_state(h)         halted (h = 1) or running (h = 0) from the next rising edge with no
//                          handshake (a core out of its own reset); cancels an answer
//   State and waits:
//     state (RC_RUNNING, RC_HALTING, RC_HALTED, RC_RESUMING, RC_STEPPING), is_halted()
//     (halted pin high, or about to rise), wait_halted(), wait_running() (return at once when
//     already so)
//   Counters and log:
//     n_halts, n_self_halts, n_resumes, n_steps (completed answers);
//     step_slots: non-trap slots retired from the step's running edge to its halted edge
//     (the expected RC_STATUS.STEP_RET is min(3, step_slots)); step_events: events of any
//     kind in that window; hs_q[$]: one rc_hs_t per answer: kind, the time and core cycle
//     at which the request was first seen, the acknowledge rose and the request was first
//     seen low; t_halted / t_running: time of the last halted / running rising edge.
// Timing: the block's outputs are sampled at the falling edge of the core clock (the value
// the core takes at the next rising edge); halted and running are driven with nonblocking
// assignments right after a rising edge. A delay d: the acknowledge is high from the
// (d + 1)th rising edge after the request was first sampled (plus the gap). The retire_bfm
// is held (hold = 1) from the edge at which running falls to the edge at which running rises;
// a step sets hold_pass = 1 at that edge, so the retire_bfm drives exactly one event in slot
// 0 in the cycle running rises; the core reports halted step delay cycles after that cycle.
// An answer once started completes (the block's reset does not cancel it).
// Checks (fail the test): a valid slot while halted is high; a step that finds no event.
class rc_core_model #(
  int RW = 2  // retirement slots per cycle
);
  typedef enum int {
    RC_RUNNING,   // running, no answer in progress
    RC_HALTING,   // running, halted after the drawn delay and gap
    RC_HALTED,    // halted, retirement held
    RC_RESUMING,  // halted, running after the drawn delay and gap
    RC_STEPPING   // running for one event (step_hint: until the halt request), then halted
  } rc_state_e;

  typedef enum int {
    HS_HALT,       // halt request answered
    HS_SELF_HALT,  // halt on the core's own (no request)
    HS_RESUME,     // resume request answered
    HS_STEP        // resume request with step answered (halted again after the step)
  } hs_kind_e;

  typedef struct {
    hs_kind_e kind;
    realtime  t_req;    // falling edge at which the request was first seen
    realtime  t_ack;    // rising edge at which halted (halt) or running (resume) rose
    realtime  t_rel;    // falling edge at which the request was first seen low
    longint   cyc_req;  // core cycle numbers of the same points (rising edges counted)
    longint   cyc_ack;
    longint   cyc_rel;
  } rc_hs_t;

  virtual rc_if    vif;
  retire_bfm #(RW) rt;
  int              core;
  string           name;

  // Knobs
  int unsigned halt_dly_min = 0;
  int unsigned halt_dly_max = 4;
  int unsigned resume_dly_min = 0;
  int unsigned resume_dly_max = 4;
  int unsigned gap_min = 0;
  int unsigned gap_max = 0;
  int unsigned step_dly_min = 0;
  int unsigned step_dly_max = 3;
  int unsigned step_wait_max = 2000;
  bit          step_hint = 0;
  bit          stall = 0;

  // State
  rc_state_e   state = RC_RUNNING;
  int unsigned n_halts;
  int unsigned n_self_halts;
  int unsigned n_resumes;
  int unsigned n_steps;
  int unsigned step_slots;
  int unsigned step_events;
  rc_hs_t      hs_q[$];
  realtime     t_halted;
  realtime     t_running;
  longint      cyc;  // rising edges of the core clock seen

  protected bit [31:0]   rng_state;
  protected int unsigned cnt;         // cycles left of the drawn delay
  protected int unsigned gap;         // cycles left of the gap
  protected bit          in_gap;      // the first pin has changed, the second not yet
  protected bit          self_pend;   // halt_self() called, not yet taken
  protected bit          force_pend;  // set_state() called
  protected bit          force_halt;
  protected bit          is_step;     // the resume being answered is a step
  protected bit          step_slot;   // the step's event was driven
  protected bit          counting;    // count the step's slots
  protected int unsigned step_wait;   // cycles the step has waited for its event
  protected bit          nxt_halted;
  protected bit          nxt_running;
  protected int          ack_hs;      // answer whose acknowledge rises at the next edge
  protected int          open_hs;     // answer waiting for its request to fall

  function new(int core, virtual rc_if vif, retire_bfm#(RW) rt, int unsigned seed = 1);
    this.core   = core;
    this.vif    = vif;
    this.rt     = rt;
    this.name   = $sformatf("rc_core_model[%0d]", core);
    rng_state   = (seed == 0) ? 32'h2545_f491 : seed;
    ack_hs      = -1;
    open_hs     = -1;
    nxt_halted  = 1'b0;
    nxt_running = 1'b1;
  endfunction

  // Drives the pins at once (before the first edge): the core is running.
  function void init();
    vif.halted  = 1'b0;
    vif.running = 1'b1;
  endfunction

  protected function int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  protected function int unsigned draw(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  protected function void fail(string why);
    $display("TEST FAILED: %s: %s (time %0t)", name, why, $time);
    $fatal(1);
  endfunction

  function bit is_halted();
    return state == RC_HALTED || state == RC_RESUMING;
  endfunction

  function void halt_self();
    if (state != RC_HALTED) self_pend = 1'b1;
  endfunction

  function void set_state(bit h);
    force_pend = 1'b1;
    force_halt = h;
  endfunction

  task wait_halted();
    wait (state == RC_HALTED || state == RC_RESUMING);
  endtask

  task wait_running();
    wait (state == RC_RUNNING || state == RC_HALTING);
  endtask

  protected function void log_req(hs_kind_e kind);
    rc_hs_t h;
    h.kind    = kind;
    h.t_req   = $realtime;
    h.t_ack   = 0;
    h.t_rel   = 0;
    h.cyc_req = cyc;
    h.cyc_ack = -1;
    h.cyc_rel = -1;
    hs_q.push_back(h);
  endfunction

  // The acknowledge of the newest answer rises at the next edge.
  protected function void log_ack_next();
    ack_hs = hs_q.size() - 1;
    hs_q[ack_hs].cyc_ack = cyc + 1;
    if (hs_q[ack_hs].kind != HS_SELF_HALT) open_hs = ack_hs;
  endfunction

  // Non-trap valid slots and valid slots in this cycle (the step's count).
  protected function void count_slots();
    for (int k = 0; k < RW; k++) begin
      if (rt.vif.valid[k] !== 1'b1) continue;
      step_events++;
      if (rt.vif.itype[k] < idl_pkg::ITYPE_EXC) step_slots++;
    end
  endfunction

  // Halted rises at the next edge (the end of a halt, self halt or step).
  protected function void to_halted();
    nxt_halted  = 1'b1;
    nxt_running = 1'b0;
    rt.hold     = 1'b1;
    rt.hold_pass = 0;
    counting    = 1'b0;
    state       = RC_HALTED;
  endfunction

  // First half of a halt: running falls (a gap follows) or both pins change at once.
  protected function bit halt_edge();
    if (!in_gap) begin
      gap = draw(gap_min, gap_max);
      if (gap != 0) begin
        nxt_running = 1'b0;
        rt.hold     = 1'b1;
        rt.hold_pass = 0;
        in_gap      = 1'b1;
        return 0;
      end
    end else if (gap > 1) begin
      gap--;
      return 0;
    end
    in_gap = 1'b0;
    return 1;
  endfunction

  // First half of a resume: halted falls (a gap follows) or both pins change at once.
  protected function bit resume_edge();
    if (!in_gap) begin
      gap = draw(gap_min, gap_max);
      if (gap != 0) begin
        nxt_halted = 1'b0;
        in_gap     = 1'b1;
        return 0;
      end
    end else if (gap > 1) begin
      gap--;
      return 0;
    end
    in_gap = 1'b0;
    return 1;
  endfunction

  // Decision at a falling edge for the next rising edge.
  protected function void decide(bit halt_req, bit resume_req, bit step);
    if (force_pend) begin
      force_pend   = 1'b0;
      self_pend    = 1'b0;
      in_gap       = 1'b0;
      counting     = 1'b0;
      ack_hs       = -1;
      open_hs      = -1;
      state        = force_halt ? RC_HALTED : RC_RUNNING;
      rt.hold      = force_halt;
      rt.hold_pass = 0;
      nxt_halted   = force_halt;
      nxt_running  = !force_halt;
      return;
    end
    if (counting) count_slots();
    // A new answer starts in RC_RUNNING (halt) or RC_HALTED (resume) only.
    if (state == RC_RUNNING && (halt_req || self_pend)) begin
      log_req(halt_req ? HS_HALT : HS_SELF_HALT);
      self_pend = 1'b0;
      cnt   = draw(halt_dly_min, halt_dly_max);
      state = RC_HALTING;
    end else if (state == RC_HALTED && resume_req) begin
      log_req(step ? HS_STEP : HS_RESUME);
      cnt     = draw(resume_dly_min, resume_dly_max);
      state   = RC_RESUMING;
      is_step = step;
    end
    if (stall) return;
    case (state)
      RC_HALTING: begin
        if (cnt != 0) cnt--;
        else if (halt_edge()) begin
          log_ack_next();
          if (hs_q[ack_hs].kind == HS_SELF_HALT) n_self_halts++;
          else n_halts++;
          to_halted();
        end
      end
      RC_RESUMING: begin
        if (cnt != 0) cnt--;
        else if (resume_edge()) begin
          nxt_halted  = 1'b0;
          nxt_running = 1'b1;
          log_ack_next();
          if (is_step) begin
            step_slots  = 0;
            step_events = 0;
            step_slot   = 1'b0;
            step_wait   = 0;
            counting    = 1'b1;
            state       = RC_STEPPING;
            if (step_hint) begin
              rt.hold = 1'b0;
            end else begin
              // One event in slot 0 at the next edge, then halted again.
              rt.hold_pass = 1;
            end
          end else begin
            rt.hold = 1'b0;
            state   = RC_RUNNING;
            n_resumes++;
          end
        end
      end
      RC_STEPPING: begin
        if (step_hint) begin
          // Runs until the block's halt request (it counts the retirement itself).
          if (halt_req) begin
            log_req(HS_HALT);
            cnt   = draw(halt_dly_min, halt_dly_max);
            state = RC_HALTING;
            n_steps++;
          end
        end else if (!step_slot) begin
          if (rt.hold_pass == 0) begin
            step_slot = 1'b1;
            cnt = draw(step_dly_min, step_dly_max);
          end else if (++step_wait > step_wait_max) begin
            fail($sformatf("step: no event to retire within %0d cycles", step_wait_max));
          end
        end
        if (!step_hint && step_slot) begin
          if (cnt != 0) cnt--;
          else if (halt_edge()) begin
            n_steps++;
            to_halted();
          end
        end
      end
      default: ;
    endcase
  endfunction

  // The release of the open answer's request.
  protected function void note_release(bit halt_req, bit resume_req);
    bit req;
    if (open_hs < 0 || hs_q[open_hs].cyc_ack > cyc) return;
    req = (hs_q[open_hs].kind == HS_HALT) ? halt_req : resume_req;
    if (!req) begin
      hs_q[open_hs].t_rel   = $realtime;
      hs_q[open_hs].cyc_rel = cyc;
      open_hs = -1;
    end
  endfunction

  // The core: forever, sample at the falling edge, drive after the rising edge.
  task run();
    forever begin
      bit h;
      bit r;
      bit s;
      @(negedge vif.clk);
      h = (vif.halt_req === 1'b1);
      r = (vif.resume_req === 1'b1);
      s = (vif.step === 1'b1);
      if (vif.halted === 1'b1) begin
        for (int k = 0; k < RW; k++)
        if (rt.vif.valid[k] === 1'b1)
          fail("a retirement slot is valid while the core reports halted");
      end
      note_release(h, r);
      decide(h, r, s);
      @(posedge vif.clk);
      cyc++;
      if (nxt_halted && vif.halted !== 1'b1) t_halted = $realtime;
      if (nxt_running && vif.running !== 1'b1) t_running = $realtime;
      if (ack_hs >= 0) begin
        hs_q[ack_hs].t_ack = $realtime;
        ack_hs = -1;
      end
      vif.halted  <= nxt_halted;
      vif.running <= nxt_running;
    end
  endtask
endclass
